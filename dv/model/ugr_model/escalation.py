import dataclasses
import enum

from .bf import BfSettings, decode
from .code import BaseMatrix
from .pkg import const
from .verify import verify

NUM_PTYPES = const("NUM_PTYPES")
RETRY_ROWS_MAX = const("RETRY_ROWS_MAX")
ZERO_OFFSETS = (0, 0, 0, 0)


class Status(enum.IntEnum):
    CLEAN = const("CPL_CLEAN")
    HARD = const("CPL_HARD")
    RETRY = const("CPL_RETRY")
    SOFT = const("CPL_SOFT")
    UNCORRECTABLE = const("CPL_UNCORRECTABLE")
    ERASED = const("CPL_ERASED")
    ABORTED = const("CPL_ABORTED")


@dataclasses.dataclass
class Epoch:
    """Tables that a job captures at admission."""
    number: int
    code: BaseMatrix
    bf: BfSettings = BfSettings()
    retry: tuple = ((), (), (), ())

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

    @property
    def flags(self):
        return (self.xfer_error << 1) | self.sense_error


def history_offsets(request):
    """Stage H offsets; the read-level history is not modelled yet, so every lookup misses."""
    return ZERO_OFFSETS


def run_job(request, epoch, read_page, erased_threshold, stage_h=None):
    """Escalate one job through stages H and R.

    read_page(offsets) returns the hard page [C, Z] sensed at the offsets, or None when the
    read fails. stage_h, when given, is the outcome of the stage-H decode, computed beforehand
    in a batch.
    """
    matrix = epoch.code
    done = Completion(tag=request.tag, status=Status.UNCORRECTABLE, epoch=epoch.number)

    def attempt(stage, offsets, erase_check, result=None):
        if result is None:
            page = read_page(offsets)
            if page is None:
                done.sense_error = 1
                done.stages.append((stage, offsets, "read failed"))
                return None
            result = decode(matrix, page, epoch.bf, erase_check=erase_check,
                            erased_threshold=erased_threshold).item()
        done.stages.append((stage, offsets, result))
        done.final_offsets = tuple(offsets)
        if not result.erased:
            done.iterations = result.iterations
            done.corrected_bits = result.corrected_bits
        return result

    # stage H
    result = attempt("H", history_offsets(request), erase_check=True, result=stage_h)
    if result is not None and result.erased:
        done.status = Status.ERASED
        return done
    if result is not None and result.converged:
        return _verdict(done, matrix, result, Status.CLEAN if result.clean else Status.HARD)

    # stage R
    for row, offsets in enumerate(epoch.retry_rows(request.ptype)):
        done.steps += 1
        result = attempt(f"R{row}", offsets, erase_check=False)
        if result is not None and result.converged:
            return _verdict(done, matrix, result, Status.RETRY)

    # stages T and S are not built, so the retry rows were the last stage
    done.status = Status.UNCORRECTABLE
    return done


def _verdict(done, matrix, result, status):
    verdict = verify(matrix, result.word)
    if verdict.ok:
        done.status = status
        done.info = verdict.info
    else:
        done.status = Status.UNCORRECTABLE
    return done
