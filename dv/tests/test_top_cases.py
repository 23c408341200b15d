import collections
import pathlib
import sys
import tomllib

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from ugr_model import bf  # noqa: E402
from ugr_model.pkg import const  # noqa: E402
from ugr_model.case import Case  # noqa: E402
from ugr_model.escalation import Status, run_job  # noqa: E402
from ugr_model.stripe import Role  # noqa: E402
from ugr_model.track import History  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parent / "cases"
FLIP_DELAY = const("BF_FLIP_DELAY")


def load(name):
    with open(CASES / f"{name}.toml", "rb") as handle:
        return Case(tomllib.load(handle))


def syndrome(matrix, x):
    syn = np.zeros((matrix.rows, x.shape[1]), dtype=np.uint8)
    for c in range(matrix.cols):
        for r, s in matrix.columns[c]:
            syn[r] ^= np.roll(x[c], -s)
    return syn


def slots_with_pending_flips(matrix, y, settings):
    """Slots before which the syndrome is zero while a decided flip has not reached it yet."""
    x = y.copy()
    syn = syndrome(matrix, y)
    pass_slots = (matrix.cols + 1) // 2
    waiting = collections.deque()
    found = []
    for t in range(settings.iter_limit * pass_slots):
        pending = any(flips.any() for _, decided in waiting for _, flips in decided)
        if not syn.any():
            if not pending:
                break
            found.append(t)
        threshold = settings.thresholds[min(t // pass_slots, len(settings.thresholds) - 1)]
        decided = []
        for c in (2 * (t % pass_slots), 2 * (t % pass_slots) + 1):
            if c >= matrix.cols:
                continue
            unsatisfied = sum(np.roll(syn[r], s).astype(np.int64) for r, s in matrix.columns[c])
            flips = (unsatisfied + settings.weight * (x[c] != y[c]) >= threshold).astype(np.uint8)
            x[c] ^= flips
            decided.append((c, flips))
        waiting.append((t, decided))
        if len(waiting) == FLIP_DELAY:
            for c, flips in waiting.popleft()[1]:
                for r, s in matrix.columns[c]:
                    syn[r] ^= np.roll(flips, -s)
    return found


def test_pending_flip_case_has_a_zero_syndrome_with_flips_in_flight():
    case = load("top_bf_pending_flip")
    hits = [job for job in case.jobs
            if slots_with_pending_flips(case.matrix, case.read_page(job)((0, 0, 0, 0)), case.bf)]
    assert len(hits) >= 2


def test_latency_case_starts_with_a_decode_at_the_iteration_limit():
    case = load("top_latency")
    first = case.jobs[0]
    result = bf.decode(case.matrix, case.read_page(first)((0, 0, 0, 0)), case.bf).item()
    assert not result.converged and result.iterations == case.bf.iter_limit
    for job in case.jobs[1:]:
        completion = run_job(job.request, case.epoch, case.read_page(job), case.erased_threshold)
        assert completion.status.name == "HARD"


@pytest.mark.parametrize("name,status,steps", [("top_retry_one", "RETRY", 1),
                                               ("top_retry_many", "RETRY", 5),
                                               ("top_uncorrectable", "UNCORRECTABLE", 5),
                                               ("top_malformed", "RETRY", 1),
                                               ("top_sense_timeout", "RETRY", 1)])
def test_escalation_cases_reach_their_stage(name, status, steps):
    case = load(name)
    reached = [run_job(job.request, case.epoch, case.read_page(job), case.erased_threshold)
               for job in case.jobs if job.kind in ("retry", "hopeless")]
    assert reached and all(item.status.name == status for item in reached)
    assert max(item.steps for item in reached) == steps


def test_commit_case_gives_each_epoch_its_own_reads():
    case = load("top_commit")
    retry_jobs = [job for job in case.jobs if job.kind == "retry"]
    for job in retry_jobs:
        outcomes = [case.run(job, number, None) for number in (1, 2, 3)]
        reads = [[offsets for _, offsets, _ in outcome.stages] for outcome in outcomes]
        assert len({tuple(map(tuple, item)) for item in reads}) == 3
    statuses = {case.run(job, number, None).status.name
                for job in retry_jobs for number in (1, 2, 3)}
    assert statuses == {"RETRY", "UNCORRECTABLE"}


def test_abort_case_has_a_decode_that_runs_to_its_limit():
    case = load("top_abort")
    hopeless = [job for job in case.jobs if job.kind == "hopeless"]
    assert len(hopeless) == 1 and hopeless[0].chan == 2 and hopeless[0].index == 5
    result = bf.decode(case.matrix, case.read_page(hopeless[0])((0, 0, 0, 0)), case.bf).item()
    assert not result.converged and result.iterations == case.bf.iter_limit == 60
    assert [job.abort for job in case.jobs if job.chan == 2] == [True] * 11 + [False] * 4


def test_flush_case_fails_the_stage_h_read_of_a_retry_job():
    case = load("top_flush")
    job = case.jobs[0]
    assert (job.chan, job.index, job.kind, job.fail_reads) == (3, 0, "retry", frozenset({0}))
    completion = case.run(job, 1, None)
    assert (completion.status.name, completion.steps, completion.sense_error) == ("RETRY", 1, 1)


def outcomes(name):
    case = load(name)
    return case, {(job.chan, job.index): by_table for job, by_table in case.outcomes()}


def test_lru_case_follows_the_replacement_order():
    # keys 0 to 3 fill the set, a hit on key 0 leaves key 1 least recent, key 4 evicts it,
    # key 1 written again evicts key 2, and key 3 still hits
    _, results = outcomes("top_history_lru")
    seen = [(results[(0, i)][0].status.name, results[(0, i)][0].steps) for i in range(9)]
    assert seen == [("RETRY", 1), ("RETRY", 2), ("RETRY", 3), ("RETRY", 4), ("CLEAN", 0),
                    ("RETRY", 3), ("RETRY", 2), ("CLEAN", 0), ("RETRY", 3)]


def test_evict_case_writes_the_evicted_key_again():
    case, results = outcomes("top_history_evict")
    sets = {History(0).set_of(job.request.die, job.request.block, job.request.ptype)
            for job in case.jobs if job.chan in (0, 1)}
    assert len(sets) == 1
    assert [job.defer_update for job in case.jobs if job.chan == 0] == [False, True, False]
    assert (results[(0, 1)][0].status.name, results[(0, 1)][0].steps) == ("RETRY", 2)
    assert (results[(0, 2)][0].status.name, results[(0, 2)][0].steps) == ("CLEAN", 0)
    assert (results[(1, 4)][0].status.name, results[(1, 4)][0].steps) == ("RETRY", 1)
    filler = [job for job in case.jobs if job.chan in (2, 3)]
    assert len(filler) + 2 > 40 and all(job.kind == "clean" for job in filler)


def test_history_case_hits_within_a_group_only():
    case, results = outcomes("top_history")
    assert [(results[(0, i)][0].status.name, results[(0, i)][0].steps) for i in range(3)] == [
        ("RETRY", 3), ("CLEAN", 0), ("RETRY", 1)]
    rows = len(case.retry[3])
    tracked = [results[(1, i)][0] for i in range(3)]
    assert all(done.stages[-1][0] == "T" and done.status.name == "RETRY" for done in tracked)
    assert [done.steps for done in tracked] == [rows + 1, rows + 1, rows + 2]
    assert tracked[2].stages[-2][2] == "read failed" and tracked[2].sense_error == 1


def test_soft_commit_case_differs_between_epochs():
    case, results = outcomes("top_soft_commit")
    first = results[(0, 0)]
    assert first[0].status.name == "SOFT" and first[1].status.name != "SOFT"
    assert case.tables_of(1)[2] != case.tables_of(2)[2]


def test_soft_fail_case_loses_reads_in_stages_s_and_t():
    _, results = outcomes("top_soft_fail")
    for chan in (0, 1):
        done = results[(chan, 0)][0]
        assert (done.status.name, done.stages[-1][0], done.stages[-1][2]) == (
            "UNCORRECTABLE", "S", "read failed")
    assert results[(2, 0)][0].status.name == "ERASED"
    tracked = results[(3, 0)][0]
    assert (tracked.status.name, [stage for stage, _, _ in tracked.stages][-2:]) == (
        "RETRY", ["T", "T"])


def test_latency_soft_four_case_has_a_soft_job_a_decode_at_the_limit_and_four_hard_pages():
    case, results = outcomes("top_latency_soft_four")
    soft = results[(0, 0)][0]
    assert (soft.status.name, soft.stages[-1][0]) == ("SOFT", "S")
    failing = case.jobs[1]
    result = bf.decode(case.matrix, case.read_page(failing)((0, 0, 0, 0)), case.bf).item()
    assert not result.converged and result.iterations == case.bf.iter_limit
    hard = [results[key][0] for key in ((0, 2), (1, 0), (2, 0), (3, 0))]
    assert all(done.status.name == "HARD" for done in hard)
    assert sum(done.iterations for done in hard) <= 3 * len(hard)


def test_ms_limit_case_decodes_its_soft_jobs_at_63_in_epoch_2():
    case, results = outcomes("top_commit_ms_limit")
    assert (case.code_of(2).ms.iter_limit, case.code_of(2).ms.fixed) == (63, True)
    soft = [key for key in results if key[1] == 32]
    assert len(soft) == 4
    for key in soft:
        first, second = results[key][0], results[key][1]
        assert first.status.name == second.status.name == "SOFT"
        assert first.iterations < 63 and second.iterations == 63


def test_retired_ahead_case_gives_epochs_2_and_4_other_retry_reads():
    case = load("top_retired_ahead")
    assert case.retry_of(2) != case.retry_of(4)
    job = next(job for job in case.jobs if job.kind == "retry" and job.chan == 2)
    assert [case.run(job, number, None).steps for number in (1, 2, 3, 4)] == [3, 2, 1, 4]


def test_abort_window_case_has_abortable_clean_jobs_on_one_channel():
    case = load("top_abort_window")
    assert {(job.chan, job.kind, job.abort) for job in case.jobs} == {(1, "clean", True)}
    assert len({job.request.tag for job in case.jobs}) == len(case.jobs) == 48


def test_cancel_wrap_case_reads_stage_s_four_reads_after_its_failed_stage_h():
    case, results = outcomes("top_cancel_wrap")
    done = results[(0, 0)][0]
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "T", "S"]
    assert (done.status.name, done.sense_error, done.stages[0][2]) == ("SOFT", 1, "read failed")
    assert {job.request.tag for job in case.jobs} == {0}


def test_cancel_wrap_abort_case_reads_once_per_job_on_one_tag():
    case, results = outcomes("top_cancel_wrap_abort")
    assert [job.abort for job in case.jobs] == [True] + [False] * 5
    assert {(job.chan, job.request.tag) for job in case.jobs} == {(0, 0)}
    assert all([stage for stage, _, _ in results[(0, i)][0].stages] == ["H"]
               and results[(0, i)][0].status.name == "CLEAN" for i in range(6))
    history = History(case.group_shift)
    keys = [history.key(job.request.die, job.request.block, job.request.ptype)
            for job in case.jobs]
    assert keys[4] == keys[5] and keys[4] not in keys[:4]
    assert case.retry[case.jobs[4].request.ptype][0] != (0, 0, 0, 0)


def test_cancel_late_cases_reuse_the_tags_of_their_first_jobs():
    case = load("top_cancel_late_abort")
    assert [(job.chan, job.abort) for job in case.jobs] == [(1, True)] * 2 + [(1, False)] * 4
    assert [job.request.tag for job in case.jobs[4:]] == [job.request.tag for job in case.jobs[:2]]
    case, results = outcomes("top_cancel_late_flush")
    done = results[(2, 0)][0]
    assert (case.jobs[0].fail_reads, done.status.name, done.steps, done.sense_error) == (
        frozenset({0}), "RETRY", 1, 1)
    assert case.jobs[4].request.tag == case.jobs[0].request.tag


@pytest.mark.parametrize("name, failed", [("top_stripe_assist_1", 1), ("top_stripe_assist_2", 2)])
def test_stripe_assist_cases_need_the_prior(name, failed):
    case = load(name)
    results = {id(job): by_table[0] for job, by_table in case.outcomes()}
    item = case.stripes[0]
    target = item.target_job
    assisted = results[id(target)]
    assert item.failed == failed
    assert assisted.status == Status.SOFT and assisted.parity_assist == 1
    plain = case.run(target, 1, None)
    assert plain.status == Status.UNCORRECTABLE and plain.parity_assist == 0
    assert [stage[0] for stage in plain.stages][-1] == "S"


@pytest.mark.parametrize("name", ["top_stripe_parity_miscorrect_odd",
                                  "top_stripe_parity_miscorrect_even"])
def test_stripe_miscorrect_cases_fail_only_by_the_crc_rule(name):
    case = load(name)
    results = {id(job): by_table[0] for job, by_table in case.outcomes()}
    item = case.stripes[0]
    parity = [job for job in item.member_jobs if job.request.stripe.role == Role.PARITY][0]
    done = results[id(parity)]
    assert done.status == Status.UNCORRECTABLE and done.final_converged
    assert item.failed == 1
    assert results[id(item.target_job)].status != Status.PARITY
