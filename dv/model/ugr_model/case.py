import argparse
import dataclasses
import pathlib
import sys
import tomllib

import numpy as np

from . import cal_case, cells, encoder, files, regs, stripe, voltage
from .bf import BfSettings, decode
from .cells import WL_CELLS
from .code import EMPTY, BaseMatrix, LIFT, commit_cause
from .codegen import CASES
from .escalation import (NO_ESTIMATE, ONE_PAIR, SUCCESS, ZERO_LLR, ZERO_OFFSETS, ZERO_PRIOR,
                         Completion, Epoch, MsConfig, Request, Status, run_job)
from .pkg import const
from .stats import DieStats
from .stripe import Role, Slots, StripeField, TargetOutcome
from .track import History
from .verify import verify

DEFAULT_CODE = "code_r16.txt"
DATA_BASE = 0x10_0000_0000
META_BASE = 0x20_0000_0000
HOPELESS_SIGMA = 48.0
ERASED_THRESH_RESET = 256
DECODE_BATCH = 128
KINDS = ("noise", "clean", "errors", "retry", "erased", "bad_crc", "hopeless", "placed",
         "skewed")
CASE_KEYS = {"seed", "code", "program_code", "erased_threshold", "bf", "cells", "retry", "jobs",
             "epochs", "epoch_count", "tag_share", "estimator", "soft", "llr", "ms", "history",
             "stripes", "cal"}
JOB_KEYS = {"channel", "kind", "count", "ptype", "bucket", "gap", "errors", "row", "fail_reads",
            "abort", "die", "block", "offsets", "sigma", "want", "defer_update", "after_previous",
            "code", "clear_history", "epoch"}
EPOCH_KEYS = {"retry", "estimator", "soft", "llr", "code", "bf", "ms"}
STRIPE_KEYS = {"slot", "members", "target", "ptype", "target_first", "gap", "prior"}
MEMBER_KEYS = {"channel", "die", "parity", "kind", "sigma", "epoch"}
TARGET_KEYS = {"channel", "die", "sigma", "epoch"}
MEMBER_KINDS = ("noise", "fail", "erased", "bad_crc")
FAIL_SIGMA = 20.0
# outcomes a job can be searched for: a status, or the stage that decides a RETRY or SOFT
WANTS = {"T": (Status.RETRY, "T"), "S": (Status.SOFT, "S")}
WANT_TRIES = 64
JOB_BLOCK_STRIDE = 1 << 10


def retry_table(description):
    rows = description.get("retry", {}).get("rows", [[], [], [], []])
    return tuple(tuple(tuple(int(o) for o in row) for row in table) for table in rows)


def estimator_table(description):
    gains = description.get("estimator", {}).get("gains")
    return NO_ESTIMATE if gains is None else tuple(tuple(int(v) for v in item) for item in gains)


def soft_table(description):
    soft = description.get("soft", {})
    if not soft:
        return ONE_PAIR
    return tuple((int(p), int(s)) for p, s in zip(soft["pairs"], soft["step"]))


def llr_table(description):
    """LLR rows per page type and bucket: a default row, overridden per page type."""
    llr = description.get("llr", {})
    if not llr:
        return ZERO_LLR
    default = tuple(int(v) for v in llr["default"])
    by_ptype = llr.get("ptype", {})
    return tuple(tuple(tuple(int(v) for v in by_ptype.get(str(p), default))
                       for _ in range(const("NUM_BUCKETS")))
                 for p in range(const("NUM_PTYPES")))


def tables_of(description):
    return (retry_table(description), estimator_table(description), soft_table(description),
            llr_table(description))


def epoch_tables(base, description):
    """Tables of a later epoch: those it names, the others as in epoch 1."""
    retry, estimator, soft, llr = base
    return (retry_table(description) if "retry" in description else retry,
            estimator_table(description) if "estimator" in description else estimator,
            soft_table(description) if "soft" in description else soft,
            llr_table(description) if "llr" in description else llr)


def table_errors(tables):
    """Refuse table values that the register fields cannot hold."""
    retry, estimator, soft, llr = tables
    gain_max = (1 << const("EST_GAIN_W")) - 1
    if any(len(rows) > const("RETRY_ROWS_MAX") for rows in retry):
        raise ValueError("more retry rows than a page type holds")
    if any(not (0 <= go <= gain_max and 0 <= gs <= gain_max and 0 <= limit <= 255)
           for go, gs, limit in estimator):
        raise ValueError(f"estimator gains above {gain_max} or a limit outside 0 to 255")
    if any(not (1 <= pairs <= 3 and 0 <= step <= 255) for pairs, step in soft):
        raise ValueError("strobe pairs outside 1 to 3 or a step outside 0 to 255")
    if any(not -16 <= value <= 15 for rows in llr for row in rows for value in row):
        raise ValueError("an LLR outside -16 to 15")


def aborted(request, number):
    """An aborted job: the steps and offsets depend on when the abort came."""
    return Completion(tag=request.tag, status=Status.ABORTED, epoch=number, die=request.die)


def decided_by(completion):
    """Status and stage of the read that decided a completion."""
    return completion.status, completion.stages[-1][0] if completion.stages else None


def load_matrix(name):
    return BaseMatrix.from_text((CASES / name).read_text())


def bf_settings(description, base=BfSettings()):
    cfg = description.get("bf", {})
    return BfSettings(thresholds=tuple(cfg.get("thresholds", base.thresholds)),
                      weight=cfg.get("weight", base.weight),
                      iter_limit=cfg.get("iter_limit", base.iter_limit))


def ms_settings(description, base=MsConfig()):
    cfg = description.get("ms", {})
    return MsConfig(offset=int(cfg.get("offset", base.offset)),
                    iter_limit=int(cfg.get("iter_limit", base.iter_limit)),
                    fixed=bool(cfg.get("fixed", base.fixed)))


@dataclasses.dataclass(frozen=True)
class CodeSettings:
    """The CODE shadow that a commit compiles: the matrix, CODE_BF and CODE_MS."""
    name: str
    bf: BfSettings
    ms: MsConfig


def code_image(matrix):
    image = np.full((const("ROWS_MAX"), const("COLS_MAX")), EMPTY, dtype=np.int64)
    image[:matrix.rows, :matrix.cols] = matrix.shifts
    return image


def code_window_lines(image, matrix):
    """CODE_DIM and the entries inside its R x C that differ from the shadow image.

    Entries outside R x C keep what the shadow held, since the compile ignores them.
    """
    lines = [regs.write(const("UGR_REG_CODE_DIM"), matrix.rows << const("UGR_CODE_DIM_ROWS_LSB"))]
    for row in range(matrix.rows):
        for col in range(matrix.cols):
            shift = int(matrix.shifts[row, col])
            if image[row, col] != shift:
                lines.append(regs.code_entry(row, col, shift))
                image[row, col] = shift
    return lines


@dataclasses.dataclass
class Job:
    chan: int
    index: int
    gap: int
    request: Request
    kind: str
    voltages: np.ndarray = None
    fail_reads: frozenset = frozenset()
    abort: bool = False
    want: str = None
    defer_update: bool = False
    after_previous: bool = False
    clear_history: bool = False
    key: tuple = None
    first_run: Completion = None
    code: str = None
    stripe: int = None
    epoch: int = None
    crc_correction: int = 0
    care: int = files.CARE_ALL
    codeword: np.ndarray = None


@dataclasses.dataclass
class Stripe:
    slot: int
    ptype: int
    gap: int
    target_first: bool
    prior: tuple
    members: list
    target: dict
    generation: int = 0
    member_jobs: list = dataclasses.field(default_factory=list)
    target_job: Job = None
    accumulator: np.ndarray = None
    failed: int = 0

    @property
    def count(self):
        return len(self.members)

    def pages(self):
        """Target and members as placed, in submission order."""
        if self.target_first:
            return [(Role.TARGET, self.target)] + [(member_role(m), m) for m in self.members]
        return [(member_role(m), m) for m in self.members] + [(Role.TARGET, self.target)]


def page_epoch(page):
    return int(page.get("epoch", 1))


def member_role(member):
    return Role.PARITY if member.get("parity", False) else Role.MEMBER


def parse_stripes(description):
    stripes = []
    for table in description.get("stripes", []):
        unknown = set(table) - STRIPE_KEYS
        unknown |= {key for member in table.get("members", []) for key in member} - MEMBER_KEYS
        unknown |= set(table.get("target", {})) - TARGET_KEYS
        if unknown:
            raise ValueError(f"unknown stripe keys: {sorted(unknown)}")
        if "slot" not in table or "members" not in table or "target" not in table:
            raise ValueError("a stripe needs slot, members and target")
        members = [dict(member) for member in table["members"]]
        item = Stripe(slot=int(table["slot"]), ptype=table.get("ptype"),
                      gap=int(table.get("gap", 0)),
                      target_first=bool(table.get("target_first", False)),
                      prior=tuple(int(a) for a in table.get("prior", (0,) * stripe.PRIORS)),
                      members=members, target=dict(table["target"]))
        if not 0 <= item.slot < stripe.STRIPES:
            raise ValueError(f"stripe slot {item.slot} outside 0 to {stripe.STRIPES - 1}")
        if not 1 <= item.count <= stripe.MEMBERS_MAX:
            raise ValueError(f"a stripe has 1 to {stripe.MEMBERS_MAX} members")
        if sum(member_role(member) == Role.PARITY for member in members) != 1:
            raise ValueError("a stripe has exactly one parity member")
        if any(member.get("kind", "noise") not in MEMBER_KINDS for member in members):
            raise ValueError(f"member kinds are {MEMBER_KINDS}")
        if len(item.prior) != stripe.PRIORS or not all(0 <= a <= stripe.PRIOR_MAX
                                                       for a in item.prior):
            raise ValueError(f"a prior is {stripe.PRIORS} magnitudes of 0 to {stripe.PRIOR_MAX}")
        places = [(int(page["channel"]), int(page["die"])) for page in members + [item.target]]
        if any(not (0 <= c < const("NUM_CHANS") and 0 <= d < const("NUM_DIES")) for c, d in places):
            raise ValueError("a stripe page outside the channels or dies")
        if len(set(places)) != len(places):
            raise ValueError("the pages of a stripe need distinct (channel, die) pairs")
        if item.gap < 0:
            raise ValueError("a negative stripe gap")
        if any(page_epoch(page) < 1 for page in members + [item.target]):
            raise ValueError("a stripe page in an epoch below 1")
        stripes.append(item)
    if len({item.slot for item in stripes}) != len(stripes):
        raise ValueError("two stripes on one slot")
    return stripes


class Case:
    def __init__(self, description):
        unknown = set(description) - CASE_KEYS
        unknown |= {key for group in description.get("jobs", []) for key in group} - JOB_KEYS
        unknown |= {key for table in description.get("epochs", []) for key in table} - EPOCH_KEYS
        if unknown:
            raise ValueError(f"unknown case keys: {sorted(unknown)}")
        # a calibration case commits the fitted rows as epoch 2
        if "cal" in description and "epochs" not in description:
            description = dict(description, epochs=[{}])
        self.description = description
        self.seed = int(description.get("seed", 1))
        self.code_name = description.get("code", DEFAULT_CODE)
        self.matrix = load_matrix(self.code_name)
        self.default_matrix = load_matrix(DEFAULT_CODE)
        self.matrices = {self.code_name: self.matrix, DEFAULT_CODE: self.default_matrix}
        self.bf = bf_settings(description)
        self.tables = tables_of(description)
        self.later_tables = [epoch_tables(self.tables, table)
                             for table in description.get("epochs", [])]
        self.retry = self.tables[0]
        self.later_retry = [tables[0] for tables in self.later_tables]
        self.ms = ms_settings(description)

        # a later epoch keeps the CODE shadow of the epoch before it unless it names its own
        self.codes = [CodeSettings(self.code_name, self.bf, self.ms)]
        for table in description.get("epochs", []):
            last = self.codes[-1]
            name = table.get("code", last.name)
            self.matrices.setdefault(name, None)
            self.codes.append(CodeSettings(name, bf_settings(table, last.bf),
                                           ms_settings(table, last.ms)))
        for name in self.matrices:
            if self.matrices[name] is None:
                self.matrices[name] = load_matrix(name)
        self.group_shift = int(description.get("history", {}).get("group_shift", 0))
        self.epoch_count = int(description.get("epoch_count", 1 + len(self.later_retry)))
        if self.epoch_count > 1 and not self.later_retry:
            raise ValueError("epoch_count above 1 needs an epochs table")
        self.erased_threshold = int(description.get("erased_threshold", ERASED_THRESH_RESET))
        cell_cfg = description.get("cells", {})
        self.cell_model = voltage.CellModel(
            sigma=float(cell_cfg.get("sigma", voltage.CellModel.sigma)),
            sigma_erased=float(cell_cfg.get("sigma_erased", voltage.CellModel.sigma_erased)),
            retention=tuple(cell_cfg.get("retention", voltage.CellModel.retention)),
            disturb=float(cell_cfg.get("disturb", voltage.CellModel.disturb)))
        for code in self.codes:
            if code.bf.errors() or code.ms.settings().errors():
                raise ValueError("decoder settings that the CODE registers cannot hold")
            if commit_cause(self.matrices[code.name], code.bf, code.ms) != const("CODE_ERR_NONE"):
                raise ValueError("a commit would refuse this code or these settings")
        for tables in [self.tables] + self.later_tables:
            table_errors(tables)
        for number in range(2, self.epoch_count + 1):
            table = description["epochs"][self.table_index(number) - 1]
            before = self.code_of(number - 1)
            carried = CodeSettings(table.get("code", before.name), bf_settings(table, before.bf),
                                   ms_settings(table, before.ms))
            if carried != self.code_of(number):
                raise ValueError(f"epoch {number} comes back round the epochs list with CODE "
                                 "settings that depend on the epoch before it")
        self.stripes = parse_stripes(description)
        for item in self.stripes:
            if item.ptype is None:
                item.ptype = int(self._rng(const("NUM_CHANS") + item.slot).integers(4))
        self.prior = self._priors()
        if self.stripes and any(group.get("abort", False)
                                for group in description.get("jobs", [])):
            raise ValueError("a case with stripes has no abortable jobs")
        if any(page_epoch(page) > self.epoch_count
               for item in self.stripes for _, page in item.pages()):
            raise ValueError("a stripe page in an epoch beyond epoch_count")
        self.slots = Slots()
        for item in self.stripes:
            item.generation = self.slots.open(item.slot, item.count)
        self.epoch = self.epoch_of(1)
        self.jobs = []
        self.wordlines = [dict() for _ in range(const("NUM_CHANS"))]
        self._build_jobs()
        self.calibration = None
        if "cal" in description:
            settings = cal_case.CalSettings.parse(description["cal"])
            self.calibration = cal_case.Calibration(self, settings)

    def table_index(self, number):
        """Epochs after the first cycle through the epochs list."""
        return 0 if number <= 1 else 1 + (number - 2) % len(self.later_tables)

    def tables_of(self, number):
        index = self.table_index(number)
        return self.tables if index == 0 else self.later_tables[index - 1]

    def retry_of(self, number):
        return self.tables_of(number)[0]

    def code_of(self, number):
        return self.codes[self.table_index(number)]

    def matrix_of(self, number):
        return self.matrices[self.code_of(number).name]

    def epoch_of(self, number):
        retry, estimator, soft, llr = self.tables_of(number)
        code = self.code_of(number)
        return Epoch(number=number, code=self.matrices[code.name], bf=code.bf, retry=retry,
                     estimator=estimator, llr=llr, soft=soft, ms=code.ms, prior=self.prior)

    def _priors(self):
        rows = list(ZERO_PRIOR)
        named = {}
        for item in self.stripes:
            if named.setdefault(item.ptype, item.prior) != item.prior:
                raise ValueError(f"two stripes of page type {item.ptype} with other priors")
            rows[item.ptype] = item.prior
        return tuple(rows)

    def home_epoch(self, job):
        """The first epoch whose code is the one the job's page was written with."""
        for number in range(1, self.epoch_count + 1):
            if self.code_of(number).name == job.code:
                return number
        return 1

    def _rng(self, *keys):
        return np.random.default_rng(np.random.SeedSequence([self.seed, *keys]))

    def _build_jobs(self):
        groups = self.description.get("jobs", [])
        channels = sorted({int(group.get("channel", 0)) for group in groups}
                          | {int(page["channel"]) for item in self.stripes
                             for _, page in item.pages()}) or [0]
        shares = self.description.get("tag_share")
        if shares is None:
            shares = [const("NUM_TAGS") // len(channels) if c in channels else 0
                      for c in range(const("NUM_CHANS"))]
        if len(shares) != const("NUM_CHANS") or sum(shares) > const("NUM_TAGS") or any(
                shares[c] < 1 for c in channels):
            raise ValueError(f"tag_share {shares} does not fit the tags")
        first_tag = [sum(shares[:c]) for c in range(const("NUM_CHANS"))]
        counts = [0] * const("NUM_CHANS")
        self._build_stripes(shares, first_tag, counts)
        for group_index, group in enumerate(groups):
            kind = group.get("kind", "noise")
            if kind not in KINDS:
                raise ValueError(f"unknown job kind {kind}")
            chan = int(group.get("channel", 0))
            want = group.get("want")
            if want is not None and want not in WANTS and want not in Status.__members__:
                raise ValueError(f"unknown outcome {want}")
            for _ in range(int(group.get("count", 1))):
                n = counts[chan]
                counts[chan] += 1
                job = None
                for attempt in range(WANT_TRIES if want else 1):
                    rng = self._rng(chan, n, attempt) if attempt else self._rng(chan, n)
                    job = self._job(chan, n, group, kind, first_tag[chan] + n % shares[chan], rng)
                    if want is None or self._reaches(job, want):
                        break
                else:
                    raise ValueError(f"no word line of channel {chan} job {n} reaches {want}")
                self.wordlines[chan][job.key] = job.voltages
                self.jobs.append(job)

    def _build_stripes(self, shares, first_tag, counts):
        """Jobs of every stripe, ahead of the jobs of the groups in their channels' lists."""
        used = [0] * const("NUM_CHANS")
        for item in self.stripes:
            for _, page in item.pages():
                used[int(page["channel"])] += 1
        if any(used[c] > shares[c] for c in range(const("NUM_CHANS"))):
            raise ValueError("the stripe requests of a channel outnumber its tags, so a waiting "
                             "target could hold back a member that reuses its tag")
        clock = 0
        last = [0] * const("NUM_CHANS")
        sequence = []
        for item in self.stripes:
            rng = self._rng(const("NUM_CHANS") + item.slot)
            wl = cells.wordline_of(int(rng.integers(1 << const("PAGE_W"))))
            words = self._stripe_words(item, rng)
            sequence += [(item, wl, words, index, role, page)
                         for index, (role, page) in enumerate(item.pages())]
        # the pages of an earlier epoch lead every list
        sequence.sort(key=lambda entry: page_epoch(entry[5]))
        for item, wl, words, index, role, page in sequence:
            number = page_epoch(page)
            chan = int(page["channel"])
            n = counts[chan]
            counts[chan] += 1
            clock += item.gap
            request = Request(tag=first_tag[chan] + n % shares[chan], die=int(page["die"]),
                              plane=0, block=chan * JOB_BLOCK_STRIDE + JOB_BLOCK_STRIDE - 1
                              - item.slot, page=wl * 4 + item.ptype, ptype=item.ptype,
                              bucket=0, stripe=StripeField(role, item.slot, item.generation))
            job = Job(chan=chan, index=n, gap=clock - last[chan], request=request,
                      kind=page.get("kind", "noise") if role != Role.TARGET else "noise",
                      code=self.code_of(number).name, stripe=self.stripes.index(item),
                      epoch=number)
            last[chan] = clock
            if role == Role.PARITY:
                job.crc_correction = stripe.crc_correction(item.count)
            job.key = (request.die, request.plane, request.block, wl)
            job.codeword = words[id(page)]
            self._stripe_wordline(item, job, page, job.codeword, index)
            self.wordlines[chan][job.key] = job.voltages
            self.jobs.append(job)
            if role == Role.TARGET:
                item.target_job = job
            else:
                item.member_jobs.append(job)

    def _stripe_words(self, item, rng):
        """Codewords of the data pages and of their parity page, keyed by page table.

        A page is written with the code of its epoch. The parity page holds the XOR of the data
        pages as the code of its own epoch encodes them, so a data page of another code enters it
        with the same information bits.
        """
        words = {}
        member = next(m for m in item.members if member_role(m) == Role.PARITY)
        matrix = self.matrix_of(page_epoch(member))
        parity = np.zeros((matrix.cols, LIFT), dtype=np.uint8)
        data = [item.target] + [m for m in item.members if member_role(m) != Role.PARITY]
        for page in data:
            info = encoder.random_info(rng, good_crc=page.get("kind") != "bad_crc")
            words[id(page)] = encoder.encode(self.matrix_of(page_epoch(page)), info)
            parity ^= encoder.encode(matrix, info)
        if member.get("kind") == "bad_crc":
            # the codeword with zero payload and K as CRC field swaps the parity rules
            shift = bytes(encoder.CRC_OFFSET) + stripe.K.to_bytes(encoder.CRC_BYTES, "little")
            parity ^= encoder.encode(matrix, shift)
        words[id(member)] = parity
        return words

    def _stripe_wordline(self, item, job, page, word, index):
        """Word line of one stripe page, drawn again until a member reaches its kind."""
        for attempt in range(WANT_TRIES):
            rng = self._rng(const("NUM_CHANS") + item.slot, index, attempt)
            pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(cells.NUM_PTYPES)]
            pages[item.ptype][:word.size] = word.reshape(-1)
            states = voltage.states_of(pages)
            if job.kind == "erased":
                job.voltages = voltage.erased(rng, self.cell_model)
                return
            if job.kind == "bad_crc":
                job.voltages = voltage.centred(states, rng)
                return
            default = FAIL_SIGMA if job.kind == "fail" else self.cell_model.sigma
            model = dataclasses.replace(self.cell_model, sigma=float(page.get("sigma", default)))
            job.voltages = voltage.program(states, model, 0, rng)
            if job.request.stripe.role == Role.TARGET:
                return
            done = self.run(job, job.epoch, None)
            job.first_run = done
            if job.kind == "fail" and done.final_word is not None and not done.final_converged:
                return
            if job.kind == "noise" and done.status in SUCCESS:
                return
        raise ValueError(f"no word line of stripe slot {item.slot} page {index} reaches "
                         f"{job.kind}")

    def _job(self, chan, n, group, kind, tag, rng):
        ptype = int(group["ptype"]) if "ptype" in group else int(rng.integers(4))
        bucket = int(group.get("bucket", 0))
        wl = cells.wordline_of(int(rng.integers(1 << const("PAGE_W"))))
        die = int(group.get("die", n % const("NUM_DIES")))
        plane = (n >> 3) & 3
        # a block of its own per job, so that no two jobs share a history key by accident
        block = int(group.get("block", chan * JOB_BLOCK_STRIDE + n))
        while (die, plane, block, wl) in self.wordlines[chan]:
            wl = (wl + 1) % (1 << (const("PAGE_W") - 2))
        request = Request(tag=tag, die=die, plane=plane, block=block, page=wl * 4 + ptype,
                          ptype=ptype, bucket=bucket)
        job = Job(chan=chan, index=n, gap=int(group.get("gap", 0)), request=request, kind=kind,
                  fail_reads=frozenset(int(k) for k in group.get("fail_reads", [])),
                  abort=bool(group.get("abort", False)), want=group.get("want"),
                  defer_update=bool(group.get("defer_update", False)),
                  after_previous=bool(group.get("after_previous", False)),
                  clear_history=bool(group.get("clear_history", False)),
                  code=group.get("code", self.code_name))
        if "epoch" in group:
            job.epoch = int(group["epoch"])
            if not 1 <= job.epoch <= self.epoch_count:
                raise ValueError(f"a job in epoch {job.epoch}, outside 1 to {self.epoch_count}")
        if job.code not in self.matrices:
            self.matrices[job.code] = load_matrix(job.code)
        job.voltages = self._wordline(job, group, rng)
        job.key = (die, plane, block, wl)
        return job

    def _reaches(self, job, want):
        home = self.home_epoch(job)
        done = self.run(job, home, None)
        if home == 1:
            job.first_run = done
        if want in WANTS:
            return decided_by(done) == WANTS[want]
        return done.status == Status[want]

    def _wordline(self, job, group, rng):
        request = job.request
        matrix = self.matrices[job.code]
        bits = matrix.bits
        if job.kind == "erased":
            return voltage.erased(rng, self.cell_model)

        # the requested page holds a codeword, the other pages random data
        pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(cells.NUM_PTYPES)]
        if job.kind == "skewed":
            info = cal_case.skewed_info(rng)
        else:
            info = encoder.random_info(rng, good_crc=job.kind != "bad_crc")
        pages[request.ptype][:bits] = encoder.encode(matrix, info).reshape(-1)
        states = voltage.states_of(pages)

        if job.kind in ("noise", "skewed"):
            model = self.cell_model
            if "sigma" in group:
                model = dataclasses.replace(model, sigma=float(group["sigma"]))
            return voltage.program(states, model, request.bucket, rng)
        if job.kind == "placed":
            return voltage.placed(states, rng, {request.ptype: tuple(group["offsets"])})
        if job.kind == "hopeless":
            model = dataclasses.replace(self.cell_model, sigma=HOPELESS_SIGMA)
            return voltage.program(states, model, request.bucket, rng)
        if job.kind == "retry":
            row = self.retry[request.ptype][int(group["row"])]
            return voltage.placed(states, rng, {request.ptype: row})
        base = voltage.centred(states, rng)
        if job.kind == "errors":
            return voltage.inject_errors(base, states, request.ptype, int(group["errors"]), rng,
                                         cols_bits=bits)
        return base

    def read_page(self, job, first=0, bits=None):
        """Reader of the job's page; read number first + k of the job fails when listed.

        A read senses bits cells, the C x 256 of the code of the job's epoch.
        """
        bits = self.matrix.bits if bits is None else bits
        count = [first]

        def read(offsets, strobes=1, step=0):
            number = count[0]
            count[0] += 1
            if number in job.fail_reads:
                return None
            pages = [page.reshape(-1, LIFT) for page in cells.sense_read(
                job.voltages[:bits], job.request.ptype, offsets, strobes, step)]
            return pages[0] if strobes == 1 else pages
        return read

    def run(self, job, number, stage_h, start=ZERO_OFFSETS, assist=None):
        """Completion of a job that captured epoch number and found start in the history.

        stage_h is the stage-H decode under the code and settings of epoch 1, so it is not used
        for an epoch with other ones.
        """
        epoch = self.epoch_of(number)
        bits = epoch.code.bits
        if epoch.code is not self.matrix or epoch.bf != self.bf:
            stage_h = None
        extra = dict(crc_correction=job.crc_correction, assist=assist)
        if stage_h is None or 0 in job.fail_reads or tuple(start) != ZERO_OFFSETS:
            return run_job(job.request, epoch, self.read_page(job, bits=bits),
                           self.erased_threshold, start=start, **extra)
        return run_job(job.request, epoch, self.read_page(job, first=1, bits=bits),
                       self.erased_threshold, stage_h=stage_h, **extra)

    def stage_h_outcomes(self):
        """Stage-H decodes of every job, run in batches because most jobs end there."""
        outcomes = []
        for first in range(0, len(self.jobs), DECODE_BATCH):
            jobs = self.jobs[first:first + DECODE_BATCH]
            pages = np.stack([cells.sense(job.voltages[:self.matrix.bits], job.request.ptype,
                                          ZERO_OFFSETS).reshape(-1, LIFT)
                              for job in jobs])
            result = decode(self.matrix, pages, self.bf, erase_check=True,
                            erased_threshold=self.erased_threshold)
            outcomes += [result.item(i) for i in range(len(jobs))]
        return outcomes

    def script(self):
        lines = regs.init_lines() + regs.base_lines(DATA_BASE, META_BASE)
        if self.erased_threshold != ERASED_THRESH_RESET:
            lines.append(regs.write(const("UGR_REG_ERASED_THRESH"), self.erased_threshold))
        if self.group_shift:
            lines.append(regs.hist_cfg(self.group_shift))
        lines += self.table_lines(1)
        if self.description.get("program_code", False):
            lines += regs.code_lines(self.matrix)
        elif self.code_name != DEFAULT_CODE:
            lines += regs.code_lines(self.matrix, self.default_matrix)
        lines += regs.bf_lines(self.bf)
        if "ms" in self.description:
            lines += regs.ms_lines(self.ms)
        lines += regs.commit_lines(self.epoch.number)
        if self.calibration is not None:
            lines += self.calibration.settings.lines()
        for item in self.stripes:
            lines += regs.stripe_open_lines(item.slot, item.count, item.generation)
        used = sorted({job.chan for job in self.jobs}) or [0]
        lines += regs.enable_lines(used)
        lines.append(regs.go())
        return lines

    def outcomes(self):
        """Completion of every job for every table set, with the history carried in job order.

        Jobs whose history keys meet are taken in the order of the case, and a job with
        defer_update writes the history only before the next job of its channel. The stimulus
        of a test must keep that order.
        """
        history = History(self.group_shift)
        deferred = {}
        unsure = set()
        results = []
        stage_h_of = {}
        for job, stage_h in zip(self.jobs, self.stage_h_outcomes()):
            if job.stripe is not None and job.request.stripe.role == Role.TARGET:
                # a target is admitted only once its members have completed
                stage_h_of[id(job)] = stage_h
                results.append((job, None))
                continue
            for item in deferred.pop(job.chan, []):
                history.update(*item)
            # firmware clears the history once every job before this one has completed
            if job.clear_history:
                history.clear()
                unsure.clear()
            request = job.request
            key = history.key(request.die, request.block, request.ptype)
            if key in unsure:
                raise ValueError(f"channel {job.chan} job {job.index} looks up a history entry "
                                 "whose contents depend on the epoch or on an abort")
            _, start = history.lookup(request.die, request.block, request.ptype)
            by_table = {}
            by_contents = {}
            # a stripe page is admitted in its own epoch only
            numbers = [job.epoch] if job.epoch is not None else range(1, self.epoch_count + 1)
            for number in numbers:
                index = self.table_index(number)
                if index in by_table:
                    continue
                contents = (self.tables_of(number), self.code_of(number))
                if contents in by_contents:
                    by_table[index] = by_contents[contents]
                elif job.first_run is not None and tuple(start) == ZERO_OFFSETS and (
                        index == 0 or job.epoch is not None):
                    by_table[index] = job.first_run
                else:
                    by_table[index] = self.run(job, number, stage_h, start)
                by_contents[contents] = by_table[index]
            writes = {done.history_write for done in by_table.values()}
            if len(writes) > 1 or (job.abort and writes != {None}):
                unsure.add(key)
            write = by_table[min(by_table)].history_write
            if write is not None:
                item = (request.die, request.block, request.ptype, write)
                if job.defer_update:
                    deferred.setdefault(job.chan, []).append(item)
                else:
                    history.update(*item)
            results.append((job, by_table))
        for item in self.stripes:
            target = item.target_job
            done = self.resolve_stripe(item, {id(job): by_table for job, by_table in results},
                                       history, stage_h_of[id(target)])
            results = [(job, {self.table_index(job.epoch): done} if job is target else by_table)
                       for job, by_table in results]
        return results

    def resolve_stripe(self, item, outcome_of, history, stage_h):
        """Outcome of the target from the slot events of the stripe's completed members.

        A member that breaks the slot is taken after the others are checked, which is one of the
        orders the block can take, and the flags of the others are then not checked.
        """
        slots = Slots()
        slots.open(item.slot, item.count)

        def result_of(job):
            return outcome_of[id(job)][self.table_index(job.epoch)]

        bindings = {id(job): slots.accept(job.request.stripe)
                    for job in self.stripe_jobs(item)}
        target = item.target_job
        breaking = [job for job in item.member_jobs if result_of(job).final_word is None]
        for job in item.member_jobs:
            done = result_of(job)
            if done.final_word is None:
                continue
            binding = bindings[id(job)]
            slots.drain(binding, job.chan * const("NUM_DIES") + job.request.die,
                        self.matrix_of(job.epoch).cols, done.final_word)
            slots.verdict(binding, done.status in SUCCESS)
        for job in item.member_jobs:
            done = result_of(job)
            binding = bindings[id(job)]
            slots.end(binding, break_slot=done.final_word is None)
            done.stripe_error = int(binding.stripe_error)
            if breaking and job not in breaking:
                job.care &= ~files.CARE_FLAGS

        binding = bindings[id(target)]
        outcome = slots.target_leaves(binding)
        request = target.request
        slot = slots.slots[item.slot]
        matrix = self.matrix_of(target.epoch)
        if outcome == TargetOutcome.WAIT:
            raise ValueError(f"the target of slot {item.slot} would wait for ever")
        if outcome in (TargetOutcome.REBUILD, TargetOutcome.ASSIST) and not slots.admitted(
                binding, matrix.cols):
            outcome = TargetOutcome.REFUSED
        if outcome == TargetOutcome.REFUSED:
            done = Completion(tag=request.tag, status=Status.UNCORRECTABLE, epoch=1,
                              die=request.die, stripe_error=1)
        elif outcome == TargetOutcome.REBUILD:
            verdict = verify(matrix, slot.accumulator)
            done = Completion(tag=request.tag, status=Status.PARITY if verdict.ok
                              else Status.UNCORRECTABLE, epoch=1, die=request.die,
                              info=verdict.info if verdict.ok else None)
        else:
            _, start = history.lookup(request.die, request.block, request.ptype)
            done = self.run(target, target.epoch, stage_h, start,
                            assist=(slot.accumulator, slot.failed))
            if done.history_write is not None:
                history.update(request.die, request.block, request.ptype, done.history_write)
        slots.target_done(binding)
        item.accumulator = slot.accumulator
        item.failed = slot.failed
        return done

    def stripe_jobs(self, item):
        return [item.target_job] + item.member_jobs if item.target_first else (
            item.member_jobs + [item.target_job])

    def die_stats(self, results):
        """Counters after every job has completed, when each job has one outcome."""
        if any(job.abort for job in self.jobs) or any(
                self.epoch_count != 1 and job.epoch is None for job in self.jobs):
            return None
        stats = DieStats()
        for _, by_table in results:
            (done,) = by_table.values()
            stats.add(done)
        return stats

    def write(self, out):
        out = pathlib.Path(out)
        out.mkdir(parents=True, exist_ok=True)
        for chan in range(const("NUM_CHANS")):
            wordlines = sorted(self.wordlines[chan].items())
            files.write_array(out / f"array{chan}.idx", out / f"array{chan}.hex", wordlines)
            files.write_lines(out / f"req{chan}.txt",
                              [files.request_line(job.gap, job.request,
                                                  files.REQ_AFTER_PREVIOUS * job.after_previous)
                               for job in self.jobs if job.chan == chan])
        files.write_lines(out / "apb.txt", [files.script_line(op) for op in self.script()])
        for number in range(2, self.epoch_count + 1):
            files.write_lines(out / f"epoch{number}.txt",
                              [files.script_line(op) for op in self.table_lines(number)])

        expected = []
        reads = []
        images = []
        failing = []
        results = self.outcomes()
        calibrated = {} if self.calibration is None else self.calibration.flags(results)
        for job, by_table in results:
            image_of = {}
            numbers = [job.epoch] if job.epoch is not None else range(1, self.epoch_count + 1)
            for number in numbers:
                # epochs with equal tables give equal outcomes
                key = self.table_index(number)
                completion = dataclasses.replace(by_table[key], epoch=number,
                                                 calibrated=calibrated.get(id(job), 0))
                if completion.info is not None and key not in image_of:
                    image_of[key] = len(images) // files.IMAGE_WORDS
                    images += files.image_lines(completion.info)
                image = image_of.get(key, files.NO_IMAGE)
                expected.append(files.completion_line(job.chan, job.index, completion, image,
                                                      care=job.care))
                reads += files.read_lines(job.chan, job.index, number, completion.stages)
            if job.abort:
                for number in range(0, self.epoch_count + 1):
                    expected.append(files.completion_line(
                        job.chan, job.index, aborted(job.request, number), files.NO_IMAGE,
                        care=files.CARE_ABORTED))
            failing += [f"{job.chan:x} {job.index:x} {read:x}" for read in sorted(job.fail_reads)]
        files.write_lines(out / "cpl.txt", expected)
        files.write_lines(out / "reads.txt", reads)
        files.write_lines(out / "fail.txt", failing)
        files.write_lines(out / "dram.hex", images)
        stats = self.die_stats(results)
        files.write_lines(out / "stats.txt", [] if stats is None else files.stats_lines(stats))
        if self.calibration is not None:
            self.calibration.write(out)

    def code_shadow_lines(self, number):
        """CODE shadow writes between the commit of epoch number - 1 and that of epoch number."""
        image = code_image(self.matrix)
        for later in range(2, number + 1):
            lines = []
            before, after = self.code_of(later - 1), self.code_of(later)
            if after.name != before.name:
                lines += code_window_lines(image, self.matrix_of(later))
            if after.bf != before.bf:
                lines += regs.bf_lines(after.bf)
            if after.ms != before.ms:
                lines += regs.ms_lines(after.ms)
        return lines

    def table_lines(self, number):
        """Shadow writes that hold the tables of epoch number."""
        retry, estimator, soft, llr = self.tables_of(number)
        lines = [] if number <= 1 else self.code_shadow_lines(number)
        for ptype, rows in enumerate(retry):
            for row, offsets in enumerate(rows):
                lines.append(regs.retry_row(ptype, row, offsets))
            lines.append(regs.retry_cfg(ptype, len(rows), *estimator[ptype]))
        if "llr" in self.description or any("llr" in item
                                             for item in self.description.get("epochs", [])):
            for ptype in range(const("NUM_PTYPES")):
                for bucket in range(const("NUM_BUCKETS")):
                    lines += regs.llr_rows(ptype, bucket, llr[ptype][bucket])
        if "soft" in self.description or any("soft" in item
                                              for item in self.description.get("epochs", [])):
            for ptype, (pairs, step) in enumerate(soft):
                lines.append(regs.llr_cfg(ptype, pairs, step))
        if self.stripes:
            for ptype, prior in enumerate(self.prior):
                lines.append(regs.llr_prior(ptype, prior))
        return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the testbench files of one case.")
    parser.add_argument("case", help="case description (TOML)")
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    with open(args.case, "rb") as handle:
        description = tomllib.load(handle)
    Case(description).write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
