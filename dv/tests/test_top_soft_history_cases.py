import copy
import pathlib
import random
import sys
import tomllib

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from ugr_model.case import Case, decided_by  # noqa: E402
from ugr_model.escalation import Status  # noqa: E402
from ugr_model.track import History  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parent / "cases"

# request lines of each channel in the refill case, as the soft_fail_refill scenario releases them
REFILL_FILL_LINES = 11
REFILL_SOFT_LINES = 5

# first request line after each phase of the history order case, per channel
HISTORY_PHASE_END = ((1, 1, 1, 1), (4, 4, 4, 4), (5, 5, 5, 5), (7, 7, 7, 7), (7, 7, 7, 8))
SHUFFLES = 2


def description(name):
    with open(CASES / f"{name}.toml", "rb") as handle:
        return tomllib.load(handle)


def summary(done):
    return (done.status, done.steps, done.iterations, done.corrected_bits, done.final_offsets,
            done.sense_error, tuple(stage[1] for stage in done.stages), done.history_write)


def soft_outcomes(case, ptype):
    """SOFT and UNCORRECTABLE counts of the jobs of one page type that reached stage S."""
    counts = {Status.SOFT: 0, Status.UNCORRECTABLE: 0}
    for job, by_table in case.outcomes():
        status, stage = decided_by(by_table[0])
        if job.request.ptype == ptype and stage == "S":
            counts[status] += 1
    return counts


def test_page_type_0_soft_jobs_succeed_and_fail_at_six_strobes():
    wide = description("top_soft_page_types")
    assert wide["soft"]["pairs"][0] == 3
    counts = soft_outcomes(Case(wide), 0)
    assert counts[Status.SOFT] >= 2 and counts[Status.UNCORRECTABLE] >= 1

    # the same word lines read with one strobe pair decode less often
    narrow = copy.deepcopy(wide)
    narrow["soft"]["pairs"][0] = 1
    assert soft_outcomes(Case(narrow), 0)[Status.SOFT] < counts[Status.SOFT]


def test_refill_case_has_one_failure_and_five_soft_jobs_per_stage():
    case = Case(description("top_soft_fail_refill"))
    done = {(job.chan, job.index): by_table[0] for job, by_table in case.outcomes()}
    failing = [done[(c, REFILL_FILL_LINES * c)] for c in range(4)]
    assert [decided_by(item) for item in failing] == [
        (Status.UNCORRECTABLE, "S"), (Status.UNCORRECTABLE, "S"), (Status.ERASED, "H"),
        (Status.RETRY, "T")]
    assert [item.sense_error for item in failing] == [1, 1, 0, 1]
    for c in range(4):
        for index in range(REFILL_FILL_LINES * c + 1,
                           REFILL_FILL_LINES * c + 1 + REFILL_SOFT_LINES):
            assert decided_by(done[(c, index)]) == (Status.SOFT, "S")

    # the scenario gives the failed reads their faults in this order
    assert [(job.chan, job.index) for job in case.jobs if job.fail_reads] == [
        (0, 0), (1, REFILL_FILL_LINES), (3, 3 * REFILL_FILL_LINES)]


def phase_of(job):
    return next(phase for phase, ends in enumerate(HISTORY_PHASE_END)
                if job.index < ends[job.chan])


def history_contents(case, results):
    """Keys and offsets held in the history after each phase, replayed in the order of results."""
    history = History(case.group_shift)
    contents = []
    phase = 0
    for job, by_table in results:
        if phase_of(job) != phase:
            contents.append(held(history))
            phase = phase_of(job)
        request = job.request
        history.lookup(request.die, request.block, request.ptype)
        if by_table[0].history_write is not None:
            history.update(request.die, request.block, request.ptype, by_table[0].history_write)
    contents.append(held(history))
    return contents


def held(history):
    return {way.key: way.offsets for ways in history.sets for way in ways if way.valid}


def test_history_order_case_is_free_in_order_within_each_phase():
    case = Case(description("top_history_order"))
    phases = [phase_of(job) for job in case.jobs]
    assert phases == sorted(phases)
    results = case.outcomes()
    expected = {(job.chan, job.index): summary(by_table[0]) for job, by_table in results}
    contents = history_contents(case, results)

    # jobs of one key meet inside the phases of readers
    for phase in (1, 3):
        keys = [(job.request.die, job.request.block >> case.group_shift)
                for job in case.jobs if phase_of(job) == phase]
        assert max(keys.count(key) for key in keys) >= 2

    # every key of the case lies in one set, and the fifth evicts the fourth
    history = History(case.group_shift)
    assert len({history.set_of(job.request.die, job.request.block, job.request.ptype)
                for job in case.jobs}) == 1
    assert len(contents[0]) == 4 and len(contents[2]) == 4
    assert (3, 1, 1576 >> case.group_shift) in contents[0]
    assert (3, 1, 1576 >> case.group_shift) not in contents[2]
    assert contents[2][(0, 1, 40 >> case.group_shift)] == (16, 16, 16, 16)

    generator = random.Random(1)
    orders = [list(reversed(range(len(case.jobs))))] + [
        generator.sample(range(len(case.jobs)), len(case.jobs)) for _ in range(SHUFFLES)]
    jobs = list(case.jobs)
    for order in orders:
        case.jobs = sorted((jobs[i] for i in order), key=phase_of)
        results = case.outcomes()
        assert {(job.chan, job.index): summary(by_table[0])
                for job, by_table in results} == expected
        # the victim of the last write depends on the order of phase 4, and nothing reads it
        assert history_contents(case, results)[:-1] == contents[:-1]
