import dataclasses
import enum

import numpy as np

from . import cells, stripe
from .bf import BfSettings, decode
from .code import BaseMatrix
from .pkg import const
from .track import Estimator
from .stripe import NO_STRIPE, StripeField
from .verify import verify

NUM_PTYPES = const("NUM_PTYPES")
NUM_BUCKETS = const("NUM_BUCKETS")
NUM_REGIONS = const("NUM_REGIONS")
RETRY_ROWS_MAX = const("RETRY_ROWS_MAX")
T_READ_TRIES = const("T_READ_TRIES")
ZERO_OFFSETS = (0, 0, 0, 0)
NO_ESTIMATE = ((0, 0, 0),) * NUM_PTYPES
ZERO_LLR = ((((0,) * NUM_REGIONS),) * NUM_BUCKETS,) * NUM_PTYPES
ONE_PAIR = ((1, 0),) * NUM_PTYPES
ZERO_PRIOR = ((0,) * const("PRIORS"),) * NUM_PTYPES


class Status(enum.IntEnum):
    CLEAN = const("CPL_CLEAN")
    HARD = const("CPL_HARD")
    RETRY = const("CPL_RETRY")
    SOFT = const("CPL_SOFT")
    UNCORRECTABLE = const("CPL_UNCORRECTABLE")
    ERASED = const("CPL_ERASED")
    ABORTED = const("CPL_ABORTED")
    PARITY = const("CPL_PARITY")


SUCCESS = (Status.CLEAN, Status.HARD, Status.RETRY, Status.SOFT, Status.PARITY)


@dataclasses.dataclass(frozen=True)
class MsConfig:
    offset: int = const("MS_OFFSET_DEFAULT")
    iter_limit: int = const("MS_ITER_LIMIT_DEFAULT")
    fixed: bool = False

    def settings(self):
        from .ms import MsSettings
        return MsSettings(offset=self.offset, iter_limit=self.iter_limit, fixed=self.fixed)


@dataclasses.dataclass
class Epoch:
    """Tables that a job captures at admission.

    estimator holds (ones gain, syndrome gain, limit) per page type, llr the 8 region LLRs per
    page type and bucket, soft (strobe pairs P, step) per page type and prior A[1] to A[4] per
    page type.
    """
    number: int
    code: BaseMatrix
    bf: BfSettings = BfSettings()
    retry: tuple = ((), (), (), ())
    estimator: tuple = NO_ESTIMATE
    llr: tuple = ZERO_LLR
    soft: tuple = ONE_PAIR
    ms: MsConfig = MsConfig()
    prior: tuple = ZERO_PRIOR

    def retry_rows(self, ptype):
        return self.retry[ptype]


@dataclasses.dataclass(frozen=True)
class Request:
    tag: int
    die: int
    plane: int
    block: int
    page: int
    ptype: int
    bucket: int
    stripe: StripeField = NO_STRIPE


@dataclasses.dataclass
class Completion:
    tag: int
    status: Status
    corrected_bits: int = 0
    iterations: int = 0
    steps: int = 0
    final_offsets: tuple = ZERO_OFFSETS
    epoch: int = 0
    sense_error: int = 0
    xfer_error: int = 0
    info: bytes = None
    stages: list = dataclasses.field(default_factory=list)
    die: int = 0
    history_write: tuple = None
    stripe_error: int = 0
    parity_assist: int = 0
    calibrated: int = 0
    final_word: np.ndarray = None
    final_converged: bool = False
    soft_regions: np.ndarray = None

    @property
    def flags(self):
        return ((self.calibrated << 4) | (self.parity_assist << 3) | (self.stripe_error << 2)
                | (self.xfer_error << 1) | self.sense_error)

    @property
    def success(self):
        return self.status in SUCCESS


def run_job(request, epoch, read_page, erased_threshold, stage_h=None, start=ZERO_OFFSETS,
            crc_correction=0, assist=None):
    """Escalate one job through stages H, R, T and S.

    read_page(offsets) returns the hard page [C, Z] sensed at the offsets, or None when the
    read fails, and read_page(offsets, strobes, step) the list of strobe pages of a soft read,
    or None. start holds the stage-H offsets from the history lookup. stage_h, when given, is
    the outcome of the stage-H decode, computed beforehand in a batch. The completion's
    history_write holds the offsets that the verdict writes to the history, or None.

    final_word holds the hard decisions of the final decode (a converged decode or that of
    stage S) whether or not it converged, and is None when there is none. crc_correction is XORed
    onto the CRC of a bound parity page with an even N. assist, for a target with failed members,
    holds the accumulator [C, Z] and the number of failed members, and biases the stage-S LLRs.
    """
    matrix = epoch.code
    done = Completion(tag=request.tag, status=Status.UNCORRECTABLE, epoch=epoch.number,
                      die=request.die)
    estimator = Estimator()

    def attempt(stage, offsets, erase_check, result=None):
        if result is None:
            page = read_page(offsets)
            if page is None:
                done.sense_error = 1
                done.stages.append((stage, offsets, "read failed"))
                return None, None
            result = decode(matrix, page, epoch.bf, erase_check=erase_check,
                            erased_threshold=erased_threshold).item()
        else:
            page = None
        done.stages.append((stage, offsets, result))
        done.final_offsets = tuple(offsets)
        if not result.erased:
            done.iterations = result.iterations
            done.corrected_bits = result.corrected_bits
            if stage != "T":
                estimator.observe(estimator.best is None, offsets, result.ones,
                                  result.syndrome_weight)
        return result, page

    # stage H
    result, _ = attempt("H", tuple(start), erase_check=True, result=stage_h)
    if result is not None and result.erased:
        done.status = Status.ERASED
        return done
    if result is not None and result.converged:
        return _verdict(done, matrix, result.word, Status.CLEAN if result.clean else Status.HARD,
                        crc_correction)

    # stage R
    for row, offsets in enumerate(epoch.retry_rows(request.ptype)):
        done.steps += 1
        result, _ = attempt(f"R{row}", tuple(offsets), erase_check=False)
        if result is not None and result.converged:
            return _verdict(done, matrix, result.word, Status.RETRY, crc_correction)

    # stage T, repeated while its read fails
    gain_ones, gain_syn, limit = epoch.estimator[request.ptype]
    tracked = estimator.estimate(matrix.cols, gain_ones, gain_syn, limit)
    hard = None
    for _ in range(T_READ_TRIES):
        done.steps += 1
        result, hard = attempt("T", tracked, erase_check=False)
        if result is not None:
            break
    if result is None:
        return done
    if result.converged:
        return _verdict(done, matrix, result.word, Status.RETRY, crc_correction)

    # stage S
    pairs, step = epoch.soft[request.ptype]
    done.steps += 1
    strobes = read_page(tracked, 2 * pairs, step)
    if strobes is None:
        done.sense_error = 1
        done.stages.append(("S", tracked, "read failed"))
        return done
    from . import llr as llr_map
    from . import ms
    regions = cells.soft_region(hard, strobes)
    done.soft_regions = regions
    channel = llr_map.map_regions(regions, epoch.llr[request.ptype][request.bucket])
    if assist is not None:
        accumulator, failed = assist
        magnitude = stripe.prior_of(epoch.prior[request.ptype], failed)
        channel = stripe.assisted_llrs(channel, accumulator, magnitude)
        done.parity_assist = 1
    soft = ms.decode(matrix, channel, epoch.ms.settings(), hard)
    done.stages.append(("S", tracked, soft))
    done.iterations = soft.iterations
    done.corrected_bits = soft.corrected_bits
    if soft.converged:
        return _verdict(done, matrix, soft.word, Status.SOFT, crc_correction)
    done.final_word = soft.word
    return done


def _verdict(done, matrix, word, status, crc_correction=0):
    done.final_word = word
    done.final_converged = True
    verdict = verify(matrix, word, crc_correction)
    if verdict.ok:
        done.status = status
        done.info = verdict.info
        if status in (Status.RETRY, Status.SOFT):
            done.history_write = done.final_offsets
    else:
        done.status = Status.UNCORRECTABLE
    return done
