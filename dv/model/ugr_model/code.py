import functools

import numpy as np

from .pkg import const

LIFT = const("LIFT")
INFO_COLS = const("INFO_COLS")
ROWS_MIN = const("ROWS_MIN")
ROWS_MAX = const("ROWS_MAX")
COL_WEIGHT_MAX = const("COL_WEIGHT_MAX")
LAYER_WEIGHT_MAX = const("LAYER_WEIGHT_MAX")
CIRCS_MAX = const("CIRCS_MAX")
ENTRY_VALID = 1 << const("UGR_CODE_ENTRY_VALID_LSB")

EMPTY = -1

# commit causes in the order in which the compile reports them
CAUSE_ORDER = (
    ("rows", const("CODE_ERR_ROWS")),
    ("circulants", const("CODE_ERR_CIRCS")),
    ("column weight", const("CODE_ERR_COL_WEIGHT")),
    ("layer weight", const("CODE_ERR_LAYER_WEIGHT")),
    ("threshold not above weight", const("CODE_ERR_THRESH")),
    ("min-sum limit", const("CODE_ERR_MS_LIMIT")),
)


class BaseMatrix:
    """Quasi-cyclic base matrix, shifts[r][c] is a shift or EMPTY."""

    def __init__(self, shifts):
        self.shifts = np.array(shifts, dtype=np.int64)
        self.rows, self.cols = self.shifts.shape
        self.columns = [[(r, int(self.shifts[r, c])) for r in range(self.rows)
                         if self.shifts[r, c] != EMPTY] for c in range(self.cols)]

        # per column: its rows, the check lane (j - s) mod Z that bit lane j sees in each, and
        # the bit lane (i + s) mod Z that check lane i sees
        lanes = np.arange(LIFT)
        self.column_rows = [np.array([r for r, _ in column], dtype=np.int64)
                            for column in self.columns]
        self.column_check_lanes = [np.array([(lanes - s) % LIFT for _, s in column]).reshape(-1, LIFT)
                                   for column in self.columns]
        self.column_bit_lanes = [np.array([(lanes + s) % LIFT for _, s in column]).reshape(-1, LIFT)
                                 for column in self.columns]

    @property
    def parity_cols(self):
        return self.cols - INFO_COLS

    @property
    def bits(self):
        return self.cols * LIFT

    def key(self):
        return self.shifts.tobytes(), self.shifts.shape

    def limit_errors(self):
        """Names of the limits the matrix breaks, empty when it is legal."""
        errors = []
        weights = (self.shifts != EMPTY)
        if not ROWS_MIN <= self.rows <= ROWS_MAX or self.cols != self.rows + INFO_COLS:
            errors.append("rows")
        if weights.sum(axis=0).max() > COL_WEIGHT_MAX:
            errors.append("column weight")
        if weights.sum(axis=1).max() > LAYER_WEIGHT_MAX:
            errors.append("layer weight")
        if weights.sum() > CIRCS_MAX:
            errors.append("circulants")
        return errors

    def syndrome(self, x):
        """Syndrome of hard words x[..., C, Z], shape [..., R, Z]."""
        x = np.asarray(x, dtype=np.uint8)
        if not hasattr(self, "_by_row"):
            rows, cols = np.nonzero(self.shifts != EMPTY)
            lanes = (np.arange(LIFT)[None, :] + self.shifts[rows, cols][:, None]) % LIFT
            used, starts = np.unique(rows, return_index=True)
            self._by_row = (cols[:, None], lanes, used, starts)
        cols, lanes, used, starts = self._by_row

        # syn[r][i] is the XOR over the circulants (r, s) of row r of x[c][(i + s) mod Z]
        syn = np.zeros(x.shape[:-2] + (self.rows, LIFT), dtype=np.uint8)
        if len(used):
            sums = np.add.reduceat(x[..., cols, lanes], starts, axis=-2, dtype=np.uint16)
            syn[..., used, :] = sums & 1
        return syn

    def flip(self, syn, c, flips):
        """Apply flipped lanes flips[B, Z] of column c to the syndromes syn[B, R, Z]."""
        syn[:, self.column_rows[c]] ^= flips[:, self.column_bit_lanes[c]]

    def unsatisfied(self, syn, c):
        """Number of unsatisfied checks of every lane of column c."""
        checks = syn[..., self.column_rows[c][:, None], self.column_check_lanes[c]]
        return checks.sum(axis=-2, dtype=np.uint8)

    def four_cycles(self):
        count = 0
        for c1 in range(self.cols):
            rows1 = dict(self.columns[c1])
            for c2 in range(c1 + 1, self.cols):
                common = [r for r, _ in self.columns[c2] if r in rows1]
                rows2 = dict(self.columns[c2])
                for i, a in enumerate(common):
                    for b in common[i + 1:]:
                        if (rows1[a] - rows1[b] - rows2[a] + rows2[b]) % LIFT == 0:
                            count += 1
        return count

    def entry_words(self):
        """CODE register words: valid bit and shift."""
        return np.where(self.shifts == EMPTY, 0, ENTRY_VALID | np.maximum(self.shifts, 0))

    def to_text(self):
        lines = [f"{self.rows:x} {self.cols:x}"]
        for row in self.entry_words():
            lines.append(" ".join(f"{int(word):03x}" for word in row))
        return "\n".join(lines) + "\n"

    @classmethod
    def from_text(cls, text):
        lines = [line.split() for line in text.splitlines()
                 if line.strip() and not line.lstrip().startswith("#")]
        rows, cols = (int(item, 16) for item in lines[0])
        shifts = np.full((rows, cols), EMPTY, dtype=np.int64)
        for r in range(rows):
            for c, item in enumerate(lines[1 + r]):
                word = int(item, 16)
                if word & ENTRY_VALID:
                    shifts[r, c] = word & (LIFT - 1)
        return cls(shifts)


def _ring_mul(a, b):
    product = np.convolve(a.astype(np.int64), b.astype(np.int64))
    folded = product[:LIFT].copy()
    folded[:len(product) - LIFT] += product[LIFT:]
    return (folded & 1).astype(np.uint8)


def _ring_inverse(a):
    # a unit of GF(2)[X]/(X^Z - 1) with Z a power of two has an order dividing Z, so its
    # inverse is a^(Z - 1), the product of a^(2^i) for i below log2(Z)
    result = np.zeros(LIFT, dtype=np.uint8)
    result[0] = 1
    square = a.copy()
    for _ in range(LIFT.bit_length() - 1):
        result = _ring_mul(result, square)
        spread = np.zeros(LIFT, dtype=np.uint8)
        np.bitwise_xor.at(spread, (2 * np.arange(LIFT)) % LIFT, square)
        square = spread
    return result


def _ring_element(shift):
    element = np.zeros(LIFT, dtype=np.uint8)
    if shift != EMPTY:
        element[shift] = 1
    return element


@functools.lru_cache(maxsize=8)
def _parity_inverse(key):
    data, shape = key
    shifts = np.frombuffer(data, dtype=np.int64).reshape(shape)
    rows = shape[0]
    left = [[_ring_element(int(shifts[r, INFO_COLS + c])) for c in range(rows)] for r in range(rows)]
    right = [[_ring_element(0) if r == c else np.zeros(LIFT, dtype=np.uint8)
              for c in range(rows)] for r in range(rows)]

    # block gauss-jordan over the circulant ring; a pivot must have odd weight
    for col in range(rows):
        pivot = next((r for r in range(col, rows) if left[r][col].sum() % 2 == 1), None)
        if pivot is None:
            raise ValueError("parity part is singular")
        left[col], left[pivot] = left[pivot], left[col]
        right[col], right[pivot] = right[pivot], right[col]
        inverse = _ring_inverse(left[col][col])
        left[col] = [_ring_mul(inverse, item) for item in left[col]]
        right[col] = [_ring_mul(inverse, item) for item in right[col]]
        for r in range(rows):
            factor = left[r][col]
            if r == col or not factor.any():
                continue
            left[r] = [item ^ _ring_mul(factor, other) for item, other in zip(left[r], left[col])]
            right[r] = [item ^ _ring_mul(factor, other) for item, other in zip(right[r], right[col])]

    # block (j, i) applied to v is sum_k e_k v[(i + k) mod Z], a cyclic convolution of v with
    # the reversed element, kept as its spectrum
    reversed_elements = np.array([[item[(-np.arange(LIFT)) % LIFT] for item in row] for row in right])
    return np.fft.fft(reversed_elements.astype(float), axis=-1)


def parity_inverse(matrix):
    """Spectra of the circulant blocks of the inverse of the parity part, [R, R, Z]."""
    return _parity_inverse(matrix.key())


def solve_parity(matrix, syn):
    """Parity columns p with H_p p = syn, for syn[..., R, Z]."""
    spectrum = np.fft.fft(np.asarray(syn, dtype=float), axis=-1)
    product = np.einsum("jik,...ik->...jk", parity_inverse(matrix), spectrum)
    return (np.rint(np.fft.ifft(product, axis=-1).real).astype(np.int64) & 1).astype(np.uint8)


def gf2_rank(matrix):
    work = np.array(matrix, dtype=np.uint8) & 1
    rank = 0
    rows, cols = work.shape
    for col in range(cols):
        pivot = next((r for r in range(rank, rows) if work[r, col]), None)
        if pivot is None:
            continue
        work[[rank, pivot]] = work[[pivot, rank]]
        for r in range(rows):
            if r != rank and work[r, col]:
                work[r] ^= work[rank]
        rank += 1
    return rank


def commit_cause(matrix, bf, ms):
    """COMMIT_STATUS cause of a commit of this CODE shadow, CODE_ERR_NONE when it is accepted."""
    broken = set(matrix.limit_errors())
    if any(t <= bf.weight for t in bf.thresholds):
        broken.add("threshold not above weight")
    if ms.iter_limit == 0:
        broken.add("min-sum limit")
    for name, cause in CAUSE_ORDER:
        if name in broken:
            return cause
    return const("CODE_ERR_NONE")
