import pytest

from ugr_model import files
from ugr_model.case import Case
from ugr_model.escalation import Status

ROWS = [[[-16, -16, -16, -16], [8, 8, 8, 8]]] * 4


def retry_job(chan, row, **fields):
    return {"channel": chan, "kind": "retry", "row": row, "ptype": 2, **fields}


def results(description):
    case = Case(description)
    return case, {(job.chan, job.index): by_table for job, by_table in case.outcomes()}


def test_blocks_are_distinct_by_default():
    case = Case({"retry": {"rows": ROWS},
                 "jobs": [{"channel": c, "kind": "clean", "count": 40} for c in range(4)]})
    keys = {(job.request.die, job.request.block, job.request.ptype) for job in case.jobs}
    assert len(keys) == len(case.jobs) == 160


def test_second_job_of_a_group_hits():
    _, done = results({"retry": {"rows": ROWS}, "history": {"group_shift": 1},
                       "tag_share": [1, 21, 21, 21],
                       "jobs": [retry_job(0, 1, die=3, block=10),
                                retry_job(0, 1, die=3, block=11, after_previous=True),
                                retry_job(0, 1, die=3, block=12, after_previous=True)]})
    outcome = [(done[(0, i)][0].status, done[(0, i)][0].steps) for i in range(3)]
    assert outcome == [(Status.RETRY, 2), (Status.CLEAN, 0), (Status.RETRY, 2)]
    assert done[(0, 1)][0].stages[0][1] == (8, 8, 8, 8)


def test_cleared_history_misses():
    _, done = results({"retry": {"rows": ROWS}, "history": {"group_shift": 1},
                       "tag_share": [1, 21, 21, 21],
                       "jobs": [retry_job(0, 1, die=3, block=10),
                                retry_job(0, 1, die=3, block=11, clear_history=True),
                                retry_job(0, 1, die=3, block=10)]})
    outcome = [(done[(0, i)][0].status, done[(0, i)][0].steps) for i in range(3)]
    assert outcome == [(Status.RETRY, 2), (Status.RETRY, 2), (Status.CLEAN, 0)]
    assert done[(0, 1)][0].stages[0][1] == (0, 0, 0, 0)

def test_deferred_update_lands_before_the_next_job_of_the_channel():
    description = {"retry": {"rows": ROWS}, "tag_share": [1, 1, 31, 31],
                   "jobs": [retry_job(0, 1, die=1, block=5, defer_update=True),
                            retry_job(1, 1, die=1, block=5),
                            retry_job(0, 1, die=1, block=5)]}
    _, done = results(description)
    # channel 1 looks up before the deferred write, channel 0's next job after it
    assert done[(1, 0)][0].steps == 2 and done[(0, 1)][0].steps == 0


def test_request_flag_and_stats_file(tmp_path):
    description = {"retry": {"rows": ROWS}, "tag_share": [1, 21, 21, 21],
                   "jobs": [retry_job(0, 0, die=2), retry_job(0, 0, die=2, gap=40,
                                                              after_previous=True),
                            {"channel": 1, "kind": "erased"}]}
    Case(description).write(tmp_path)
    requests = (tmp_path / "req0.txt").read_text().splitlines()
    assert [int(line.split()[-2], 16) for line in requests] == [0, files.REQ_AFTER_PREVIOUS]
    assert [int(line.split()[-1], 16) for line in requests] == [0, 0]
    stats = [[int(v, 16) for v in line.split()] for line in
             (tmp_path / "stats.txt").read_text().splitlines()]
    assert [line[0] for line in stats] == list(range(8))
    assert stats[2][1:] == [2, 0, 0, 0, 2, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0, 0]
    assert stats[0][1:] == [1] + [0] * 13 + [1, 0, 0]


def test_no_stats_with_several_epochs(tmp_path):
    description = {"retry": {"rows": ROWS}, "epochs": [{"retry": {"rows": ROWS}}],
                   "jobs": [{"channel": 0, "kind": "clean"}]}
    Case(description).write(tmp_path)
    assert (tmp_path / "stats.txt").read_text() == ""


def test_epoch_dependent_entry_is_not_looked_up_again():
    other = [[[-16, -16, -16, -16]]] * 4
    description = {"retry": {"rows": ROWS}, "epochs": [{"retry": {"rows": other}}],
                   "tag_share": [1, 21, 21, 21],
                   "jobs": [retry_job(0, 1, die=4, block=9),
                            retry_job(0, 1, die=4, block=9, after_previous=True)]}
    with pytest.raises(ValueError, match="history entry"):
        Case(description).outcomes()


@pytest.mark.parametrize("key,value", [("estimator", {"gains": [[0, 16, 24]] * 4}),
                                       ("soft", {"pairs": [4, 1, 1, 1], "step": [1] * 4}),
                                       ("llr", {"default": [16, 0, 0, 0, 0, 0, 0, 0]})])
def test_tables_the_registers_cannot_hold(key, value):
    with pytest.raises(ValueError):
        Case({key: value, "jobs": [{"channel": 0, "kind": "clean"}]})
