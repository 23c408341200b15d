import hashlib
import pathlib
import tomllib

import numpy as np
import pytest

from ugr_model import cells, files
from ugr_model.case import CASES, Case, main
from ugr_model.encoder import crc_ok
from ugr_model.escalation import Status

SMOKE = CASES / "smoke.toml"


def digest(folder):
    return {path.name: hashlib.sha256(path.read_bytes()).hexdigest()
            for path in sorted(pathlib.Path(folder).iterdir())}


@pytest.fixture(scope="module")
def smoke(tmp_path_factory):
    out = tmp_path_factory.mktemp("smoke")
    assert main([str(SMOKE), str(out)]) == 0
    return out


def completions(folder):
    records = []
    for line in (folder / "cpl.txt").read_text().splitlines():
        fields = [int(item, 16) for item in line.split()]
        records.append(dict(zip(["chan", "index", "tag", "status", "corrected", "iterations",
                                 "steps", "o0", "o1", "o2", "o3", "epoch", "flags", "image",
                                 "care"], fields)))
    return records


def test_deterministic(smoke, tmp_path):
    assert main([str(SMOKE), str(tmp_path)]) == 0
    assert digest(smoke) == digest(tmp_path)


def test_outcome_of_each_kind(smoke):
    records = completions(smoke)
    status = [Status(record["status"]) for record in records]
    assert all(item in (Status.CLEAN, Status.HARD) for item in status[:4])
    assert status[4:] == [Status.CLEAN, Status.HARD, Status.RETRY, Status.ERASED,
                          Status.UNCORRECTABLE, Status.UNCORRECTABLE]
    assert records[5]["corrected"] == 60
    assert (records[6]["steps"], records[6]["o0"]) == (2, 0xE8)
    # the hopeless page also runs stages T and S
    assert records[8]["steps"] == 0 and records[9]["steps"] == 4
    assert [record["image"] for record in records[7:]] == [0xFFFFFFFF] * 3
    assert all(record["epoch"] == 1 and record["care"] == 0xFF for record in records)


def test_array_senses_like_model(smoke):
    case = Case(tomllib.loads(SMOKE.read_text()))
    array = files.read_array(smoke / "array0.idx", smoke / "array0.hex")
    job = case.jobs[5]
    wl = cells.wordline_of(job.request.page)
    volts = array[(job.request.die, job.request.plane, job.request.block, wl)]
    assert np.array_equal(volts, job.voltages)
    hard = cells.sense(volts[:case.matrix.bits], job.request.ptype, (0, 0, 0, 0))
    assert np.array_equal(hard.reshape(-1, 256), case.read_page(job)((0, 0, 0, 0)))


def test_dram_image_layout(smoke):
    case = Case(tomllib.loads(SMOKE.read_text()))
    lines = (smoke / "dram.hex").read_text().splitlines()
    records = completions(smoke)
    with_data = [record for record in records if record["image"] != 0xFFFFFFFF]
    assert len(lines) == 129 * len(with_data)
    word = bytes.fromhex(lines[128])[::-1]
    assert len(word) == 32
    first = records[0]
    assert first["image"] == 0
    info = b"".join(bytes.fromhex(line)[::-1] for line in lines[:129])
    assert crc_ok(info)
    assert case.jobs[0].request.tag == first["tag"]


def test_script_starts_with_init_and_commits(smoke):
    lines = (smoke / "apb.txt").read_text().splitlines()
    assert lines[0] == "P 4 1 1"
    assert "W 10 1 0" in lines
    assert lines[-1] == "G 0 0 0"
    assert all(line.split()[0] in "WRPDEG" and len(line.split()) == 4 for line in lines)


@pytest.fixture(scope="module", params=["smoke", "hard_traffic", "retry_rows", "code_r20", "bf_limit"])
def built(request, tmp_path_factory):
    out = tmp_path_factory.mktemp(request.param)
    assert main([str(CASES / f"{request.param}.toml"), str(out)]) == 0
    return request.param, out


def test_every_case_builds(built):
    name, out = built
    records = completions(out)
    requests = []
    for chan in range(4):
        lines = (out / f"req{chan}.txt").read_text().splitlines()
        requests += [(chan, index, int(line.split()[1], 16)) for index, line in enumerate(lines)]
        assert int((out / f"array{chan}.idx").read_text().split()[0], 16) == len(lines)
    assert sorted((r["chan"], r["index"], r["tag"]) for r in records) == requests
    images = sum(1 for r in records if r["image"] != 0xFFFFFFFF)
    assert len((out / "dram.hex").read_text().splitlines()) == 129 * images

    if name == "hard_traffic":
        assert all(Status(r["status"]) in (Status.CLEAN, Status.HARD) for r in records)
        assert 2.5 <= np.mean([r["iterations"] for r in records]) <= 3.5
    if name == "retry_rows":
        assert [(Status(r["status"]), r["steps"]) for r in records] == [
            (Status.RETRY, 1), (Status.RETRY, 4), (Status.RETRY, 5), (Status.RETRY, 32),
            (Status.UNCORRECTABLE, 2), (Status.UNCORRECTABLE, 8)]
    if name == "code_r20":
        lines = (out / "apb.txt").read_text().splitlines()
        assert "W 1600 14 0" in lines


def test_refuses_unknown_keys_and_illegal_settings():
    with pytest.raises(ValueError):
        Case({"seed": 1, "sigma": 3})
    with pytest.raises(ValueError):
        Case({"jobs": [{"kind": "noise", "errrors": 3}]})
    with pytest.raises(ValueError):
        Case({"bf": {"thresholds": [1, 1, 1, 1, 1, 1, 1, 1], "weight": 1}})


EPOCHS = {
    "seed": 5,
    "epoch_count": 4,
    "retry": {"rows": [[[-12, -12, -12, -12]], [], [], []]},
    "epochs": [{"retry": {"rows": [[[20, 20, 20, 20], [-12, -12, -12, -12]], [], [], []]}},
               {"retry": {"rows": [[], [], [], []]}}],
    "tag_share": [4, 0, 0, 2],
    "jobs": [{"channel": 0, "kind": "retry", "row": 0, "ptype": 0, "abort": True},
             {"channel": 3, "kind": "retry", "row": 0, "ptype": 0, "fail_reads": [0]},
             {"channel": 3, "kind": "clean", "count": 3}],
}


@pytest.fixture(scope="module")
def epochs(tmp_path_factory):
    out = tmp_path_factory.mktemp("epochs")
    Case(EPOCHS).write(out)
    return out


def reads_of(folder):
    reads = {}
    for line in (folder / "reads.txt").read_text().splitlines():
        chan, index, epoch, number, *offsets = (int(item, 16) for item in line.split())
        sequence = reads.setdefault((chan, index, epoch), [])
        assert number == len(sequence)
        sequence.append(tuple(offset - 256 if offset > 127 else offset for offset in offsets))
    return reads


def test_one_line_per_epoch_and_cycling_tables(epochs):
    records = [r for r in completions(epochs) if Status(r["status"]) != Status.ABORTED]
    first = {r["epoch"]: (Status(r["status"]), r["steps"]) for r in records
             if (r["chan"], r["index"]) == (0, 0)}
    # epoch 4 takes the tables of epoch 2 again
    assert first == {1: (Status.RETRY, 1), 2: (Status.RETRY, 2), 3: (Status.UNCORRECTABLE, 2),
                     4: (Status.RETRY, 2)}
    reads = reads_of(epochs)
    assert reads[(0, 0, 2)] == [(0, 0, 0, 0), (20, 20, 20, 20), (-12, -12, -12, -12)]
    # stages T and S read at the stage-H offsets, the only observation
    assert reads[(0, 0, 3)] == [(0, 0, 0, 0)] * 3
    script = (epochs / "epoch2.txt").read_text().splitlines()
    assert script[0].startswith("W 1000 14141414") and "W 1200 2 0" in script
    assert not (epochs / "epoch5.txt").exists()


def test_failed_read_sets_sense_error(epochs):
    records = [r for r in completions(epochs) if (r["chan"], r["index"], r["epoch"]) == (3, 0, 1)]
    assert [(Status(r["status"]), r["steps"], r["flags"]) for r in records] == [
        (Status.RETRY, 1, 1)]
    assert (epochs / "fail.txt").read_text().split() == ["3", "0", "0"]


def test_aborted_lines_cover_epoch_zero_and_free_fields(epochs):
    aborted = [r for r in completions(epochs) if Status(r["status"]) == Status.ABORTED]
    assert sorted(r["epoch"] for r in aborted) == [0, 1, 2, 3, 4]
    assert all((r["chan"], r["index"], r["image"]) == (0, 0, 0xFFFFFFFF) for r in aborted)
    assert all(r["care"] == files.CARE_ABORTED for r in aborted)
    assert not files.CARE_ABORTED & 0x58


def test_tag_share():
    tags = [(job.chan, job.request.tag) for job in Case(EPOCHS).jobs]
    assert tags == [(0, 0), (3, 4), (3, 5), (3, 4), (3, 5)]
    with pytest.raises(ValueError):
        Case({**EPOCHS, "tag_share": [60, 0, 0, 10]})
    with pytest.raises(ValueError):
        Case({"epoch_count": 3})
