from .code import ENTRY_VALID, INFO_COLS
from .pkg import const

C = const


def _field(value, lsb):
    return value << lsb


def write(address, data, error=0):
    return ("W", address, data & 0xFFFFFFFF, error)


def read(address, value, mask=0xFFFFFFFF):
    return ("R", address, value, mask)


def poll(address, value, mask):
    return ("P", address, value, mask)


def go():
    return ("G", 0, 0, 0)


def offsets_word(offsets):
    word = 0
    for level, offset in enumerate(offsets):
        word |= (offset & 0xFF) << (8 * level)
    return word


def retry_row(ptype, row, offsets):
    address = C("UGR_WIN_RETRY") + ptype * C("UGR_WIN_RETRY_PTYPE_STRIDE") + row * C(
        "UGR_WIN_RETRY_ROW_STRIDE")
    return write(address, offsets_word(offsets))


def retry_cfg(ptype, rows, gain_ones=0, gain_syn=0, limit=0):
    address = C("UGR_WIN_RETRY_CFG") + ptype * C("UGR_WIN_RETRY_CFG_PTYPE_STRIDE")
    data = (_field(rows, C("UGR_RETRY_CFG_ROWS_LSB")) | _field(gain_ones, C("UGR_RETRY_CFG_GAIN_ONES_LSB"))
            | _field(gain_syn, C("UGR_RETRY_CFG_GAIN_SYN_LSB")) | _field(limit & 0xFF, C("UGR_RETRY_CFG_LIMIT_LSB")))
    return write(address, data)


def code_entry(row, col, shift):
    address = C("UGR_WIN_CODE") + row * C("UGR_WIN_CODE_ROW_STRIDE") + col * C("UGR_WIN_CODE_COL_STRIDE")
    return write(address, 0 if shift < 0 else ENTRY_VALID | shift)


def _shift_at(matrix, row, col):
    return int(matrix.shifts[row, col]) if row < matrix.rows and col < matrix.cols else -1


def code_lines(matrix, previous=None):
    """CODE shadow writes that turn the previous matrix into matrix, every entry without one."""
    assert matrix.cols == matrix.rows + INFO_COLS
    lines = [write(C("UGR_REG_CODE_DIM"), _field(matrix.rows, C("UGR_CODE_DIM_ROWS_LSB")))]
    for row in range(C("ROWS_MAX")):
        for col in range(C("COLS_MAX")):
            shift = _shift_at(matrix, row, col)
            if previous is None or _shift_at(previous, row, col) != shift:
                lines.append(code_entry(row, col, shift))
    return lines


def bf_lines(settings):
    thresholds = 0
    for k, value in enumerate(settings.thresholds):
        thresholds |= value << (C("BF_THRESH_W") * k)
    return [
        write(C("UGR_REG_CODE_BF"), _field(settings.iter_limit, C("UGR_CODE_BF_ITER_LSB"))
              | _field(settings.weight, C("UGR_CODE_BF_WEIGHT_LSB"))),
        write(C("UGR_REG_CODE_BF_THRESH"), thresholds),
    ]


def commit_lines(epoch_number):
    busy = 1 << C("UGR_COMMIT_STATUS_BUSY_LSB")
    error = 1 << C("UGR_COMMIT_STATUS_ERROR_LSB")
    epoch_mask = (1 << C("EPOCH_W")) - 1
    valid = 1 << C("UGR_EPOCH_VALID_LSB")
    return [
        write(C("UGR_REG_COMMIT"), 1 << C("UGR_COMMIT_REQUEST_LSB")),
        poll(C("UGR_REG_COMMIT_STATUS"), 0, busy),
        read(C("UGR_REG_COMMIT_STATUS"), 0, error),
        read(C("UGR_REG_EPOCH"), valid | epoch_number, valid | epoch_mask),
    ]


def init_lines():
    done = 1 << C("UGR_STATUS_INIT_DONE_LSB")
    return [poll(C("UGR_REG_STATUS"), done, done), read(C("UGR_REG_ID"), C("UGR_ID_VALUE"))]


def base_lines(data_base, meta_base):
    return [
        write(C("UGR_REG_DATA_BASE_LO"), data_base & 0xFFFFFFFF),
        write(C("UGR_REG_DATA_BASE_HI"), data_base >> 32),
        write(C("UGR_REG_META_BASE_LO"), meta_base & 0xFFFFFFFF),
        write(C("UGR_REG_META_BASE_HI"), meta_base >> 32),
    ]


def enable_lines(channels):
    mask = 0
    for channel in channels:
        mask |= 1 << channel
    return [write(C("UGR_REG_CHAN_ENABLE"), mask)]


def llr_rows(ptype, bucket, llrs):
    """The two words of one LLR row, regions 4h to 4h + 3 in bytes 0 to 3 of word h."""
    base = C("UGR_WIN_LLR") + ptype * C("UGR_WIN_LLR_PTYPE_STRIDE") + bucket * C(
        "UGR_WIN_LLR_BUCKET_STRIDE")
    lines = []
    for h in range(2):
        word = 0
        for k in range(4):
            word |= (llrs[4 * h + k] & ((1 << C("LLR_W")) - 1)) << (8 * k)
        lines.append(write(base + 4 * h, word))
    return lines


def llr_cfg(ptype, pairs, step):
    address = C("UGR_WIN_LLR_CFG") + ptype * C("UGR_WIN_LLR_CFG_PTYPE_STRIDE")
    return write(address, _field(pairs, C("UGR_LLR_CFG_PAIRS_LSB"))
                 | _field(step & 0xFF, C("UGR_LLR_CFG_STEP_LSB")))


def ms_lines(settings):
    return [write(C("UGR_REG_CODE_MS"), _field(settings.iter_limit, C("UGR_CODE_MS_ITER_LSB"))
                  | _field(settings.offset, C("UGR_CODE_MS_OFFSET_LSB"))
                  | _field(int(settings.fixed), C("UGR_CODE_MS_FIXED_LSB")))]


def hist_cfg(group_shift):
    return write(C("UGR_REG_HIST_CFG"), group_shift)


def stats_address(die, counter):
    return C("UGR_WIN_STATS") + die * C("UGR_WIN_STATS_DIE_STRIDE") + 4 * counter


def llr_prior(ptype, prior):
    address = C("UGR_WIN_LLR_PRIOR") + ptype * C("UGR_WIN_LLR_PRIOR_PTYPE_STRIDE")
    data = 0
    for k, magnitude in enumerate(prior):
        data |= _field(magnitude, C("UGR_LLR_PRIOR_A_LSB") + k * C("UGR_LLR_PRIOR_A_STRIDE"))
    return write(address, data)


def stripe_open_lines(slot, count, generation):
    """Open a slot with N members and check the generation it shows."""
    address = C("UGR_REG_STRIPE_OPEN") + slot * C("UGR_REG_STRIPE_STRIDE")
    mask = ((1 << C("UGR_STRIPE_OPEN_GENERATION_W")) - 1) << C("UGR_STRIPE_OPEN_GENERATION_LSB")
    return [write(address, _field(count, C("UGR_STRIPE_OPEN_COUNT_LSB"))),
            read(address, generation << C("UGR_STRIPE_OPEN_GENERATION_LSB"), mask)]


def stats_parity_address(die):
    return C("UGR_WIN_STATS_PARITY") + die * C("UGR_WIN_STATS_PARITY_DIE_STRIDE")
