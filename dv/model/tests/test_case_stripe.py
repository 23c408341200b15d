import numpy as np
import pytest

from ugr_model import encoder, files, regs, stripe
from ugr_model.case import Case
from ugr_model.escalation import Status
from ugr_model.pkg import const
from ugr_model.stripe import Role

SOFT = {"pairs": [3] * 4, "step": [8] * 4}
LLR = {"default": [10, 5, 3, 1, -10, -5, -3, -1]}
FOUR_CHANNELS = [(1, 0), (2, 0), (3, 0), (0, 1), (1, 1), (2, 1), (3, 1), (0, 2)]


def description(members, target=(0, 0), parity=-1, seed=1, sigma=None, **extra):
    placed = [{"channel": c, "die": d} for c, d in members]
    placed[parity]["parity"] = True
    table = {"slot": 1, "ptype": 2, "target": {"channel": target[0], "die": target[1]},
             "members": placed, "prior": [4, 3, 2, 2]}
    if sigma is not None:
        table["target"]["sigma"] = sigma
    table.update(extra)
    return {"seed": seed, "soft": SOFT, "llr": LLR, "stripes": [table]}


def kinds(case, **by_index):
    for index, fields in by_index.items():
        case["stripes"][0]["members"][int(index[1:])].update(fields)
    return case


def cpl_lines(folder):
    names = ("chan", "index", "tag", "status", "corrected", "iterations", "steps", "o0", "o1",
             "o2", "o3", "epoch", "flags", "image", "care")
    return [dict(zip(names, (int(v, 16) for v in line.split())))
            for line in (folder / "cpl.txt").read_text().splitlines()]


def outcome(case):
    item = case.stripes[0]
    results = dict((id(job), by_table[0]) for job, by_table in case.outcomes())
    return item, results[id(item.target_job)], [results[id(job)] for job in item.member_jobs]


@pytest.mark.parametrize("count", [4, 5, 7, 8])
def test_exact_rebuild_on_four_channels(tmp_path, count):
    case = Case(description(FOUR_CHANNELS[:count], seed=count))
    case.write(tmp_path)
    item = case.stripes[0]
    assert {job.chan for job in item.member_jobs} == {0, 1, 2, 3}
    lines = cpl_lines(tmp_path)
    target = lines[-1]
    assert target["status"] == Status.PARITY and target["flags"] == 0
    assert (target["corrected"], target["iterations"], target["steps"]) == (0, 0, 0)
    assert all(line["status"] in (Status.CLEAN, Status.HARD) and line["flags"] == 0
               for line in lines[:-1])
    assert item.failed == 0

    # the rebuilt image is the target's own data as written
    images = (tmp_path / "dram.hex").read_text().splitlines()
    image = images[target["image"] * 129:(target["image"] + 1) * 129]
    job = item.target_job
    assert (item.accumulator == job.codeword).all()
    expected = encoder.columns_to_bytes(job.codeword[:129])
    assert image == files.image_lines(expected)
    assert encoder.crc_ok(expected)

    # reads: none for the target
    reads = (tmp_path / "reads.txt").read_text().splitlines()
    assert not [r for r in reads if r.split()[:2] == [f"{job.chan:x}", f"{job.index:x}"]]

    # request stripe fields, opening and prior lines, PARITY counter
    for member in item.member_jobs + [job]:
        line = (tmp_path / f"req{member.chan}.txt").read_text().splitlines()[member.index]
        role = member.request.stripe.role
        assert int(line.split()[-1], 16) == (int(role) << 6) | (1 << 4) | 1
    assert sum(1 for j in item.member_jobs if j.request.stripe.role == Role.PARITY) == 1
    script = (tmp_path / "apb.txt").read_text().splitlines()
    opening = [f"W {0xA4:x} {count:x} 0", f"R {0xA4:x} 1 f"]
    assert script[script.index(opening[0]) + 1] == opening[1]
    assert script.index(opening[0]) > script.index("W 10 1 0")
    assert f"W {0x1518:x} {0x2234:x} 0" in script
    stats = [[int(v, 16) for v in line.split()]
             for line in (tmp_path / "stats.txt").read_text().splitlines()]
    assert all(len(line) == 18 for line in stats)
    assert stats[job.request.die][17] == 1


def test_parity_member_checked_with_k_when_even(tmp_path):
    case = Case(description(FOUR_CHANNELS[:4]))
    item, target, members = outcome(case)
    parity = item.member_jobs[-1]
    assert parity.crc_correction == stripe.K
    assert members[-1].status in (Status.CLEAN, Status.HARD)
    assert target.status == Status.PARITY
    odd = Case(description(FOUR_CHANNELS[:3]))
    assert odd.stripes[0].member_jobs[-1].crc_correction == 0


@pytest.mark.parametrize("failed", [1, 2])
def test_assisted_target(tmp_path, failed):
    case = Case(kinds(description(FOUR_CHANNELS[:4], seed=10 + failed, sigma=19.0),
                      **{f"m{k}": {"kind": "fail"} for k in range(failed)}))
    case.write(tmp_path)
    item, target, members = outcome(case)
    assert item.failed == failed
    assert [m.status for m in members[:failed]] == [Status.UNCORRECTABLE] * failed
    assert all(not m.final_converged and m.final_word is not None for m in members[:failed])

    # the accumulator misses the target by the errors of the failed members' decisions
    errors = np.zeros_like(item.accumulator)
    for job, done in zip(item.member_jobs[:failed], members[:failed]):
        assert done.stages[-1][0] == "S" and (done.stages[-1][2].word == done.final_word).all()
        assert (done.final_word != job.codeword).any()
        errors ^= done.final_word ^ job.codeword
    assert all((done.final_word == job.codeword).all()
               for job, done in zip(item.member_jobs[failed:], members[failed:]))
    assert (item.accumulator == item.target_job.codeword ^ errors).all()
    assert "S" in [s[0] for s in target.stages]
    assert target.parity_assist == 1
    line = cpl_lines(tmp_path)[-1]
    assert line["flags"] & 8 and line["status"] == target.status


@pytest.mark.parametrize("count", [3, 4])
def test_miscorrected_parity_page(tmp_path, count):
    case = Case(kinds(description(FOUR_CHANNELS[:count], seed=20 + count, sigma=19.0),
                      **{f"m{count - 1}": {"kind": "bad_crc"}}))
    case.write(tmp_path)
    item, target, members = outcome(case)
    parity = members[-1]
    parity_word = item.member_jobs[-1].codeword
    assert (parity.final_word == parity_word).all()
    # the decode converges to a codeword whose CRC field follows the other rule
    assert parity.status == Status.UNCORRECTABLE and parity.final_converged
    assert parity.stages[0][0] == "H" and parity.steps == 0 and parity.info is None
    info = encoder.columns_to_bytes(parity.final_word[:129])
    assert stripe.crc_field_ok(info, stripe.crc_correction(count + 1))
    assert not stripe.crc_field_ok(info, stripe.crc_correction(count))
    assert item.failed == 1
    true_parity = np.bitwise_xor.reduce([job.codeword for job in item.member_jobs[:-1]]
                                        + [item.target_job.codeword])
    assert (parity_word != true_parity).any()
    assert (item.accumulator ^ item.target_job.codeword == parity_word ^ true_parity).all()
    assert target.stages[-1][0] == "S" and target.parity_assist == 1
    assert cpl_lines(tmp_path)[-2]["flags"] == 0


def test_erased_member_breaks_the_slot(tmp_path):
    case = Case(kinds(description(FOUR_CHANNELS[:4], seed=4), m1={"kind": "erased"}))
    case.write(tmp_path)
    lines = cpl_lines(tmp_path)
    assert lines[1]["status"] == Status.ERASED and lines[1]["flags"] == 4
    assert lines[-1]["status"] == Status.UNCORRECTABLE and lines[-1]["flags"] == 4
    assert lines[-1]["image"] == files.NO_IMAGE and lines[-1]["steps"] == 0
    for line in (lines[0], lines[2], lines[3]):
        assert line["care"] == files.CARE_ALL & ~files.CARE_FLAGS
    assert lines[-1]["care"] == files.CARE_ALL


def test_submission_order_and_gaps(tmp_path):
    members = [(1, 0), (2, 0), (1, 1), (0, 2)]
    case = Case(description(members, gap=100, target_first=True))
    case.write(tmp_path)
    gaps = {c: [int(line.split()[0], 16) for line in
                (tmp_path / f"req{c}.txt").read_text().splitlines()] for c in range(3)}
    # the target at 100, members at 200, 300, 400 and 500
    assert gaps == {0: [100, 400], 1: [200, 200], 2: [300]}
    tags = [job.request.tag for job in case.jobs]
    assert len(set(tags)) == len(tags)


@pytest.mark.parametrize("change,message", [
    (lambda d: d["stripes"][0]["members"][0].update(parity=True), "parity"),
    (lambda d: d["stripes"][0]["members"].append({"channel": 1, "die": 0}), "distinct"),
    (lambda d: d["stripes"][0].update(colour=1), "unknown"),
    (lambda d: d["stripes"][0].update(prior=[16, 0, 0, 0]), "prior"),
    (lambda d: d["stripes"][0]["members"][0].update(kind="hopeless"), "kinds"),
    (lambda d: d["stripes"].append(dict(d["stripes"][0])), "slot"),
    (lambda d: d.update(tag_share=[1, 1, 1, 1]), "outnumber"),
    (lambda d: d["stripes"][0]["target"].update(epoch=2), "beyond epoch_count"),
    (lambda d: d.update(jobs=[{"channel": 3, "abort": True}]), "abortable"),
])
def test_refused_stripe_tables(change, message):
    case = description([(1, 0), (2, 0), (0, 1)])
    change(case)
    with pytest.raises(ValueError, match=message):
        Case(case)


def test_too_many_members():
    places = [(c, d) for c in range(4) for d in range(8)][1:]
    with pytest.raises(ValueError, match="1 to 31"):
        Case(description(places + [(0, 0)]))
    assert regs.stripe_open_lines(3, 31, 4)[0][1] == const("UGR_REG_STRIPE_OPEN") + 12


def test_two_stripes(tmp_path):
    case = description([(1, 0), (0, 1)], gap=10)
    second = {"slot": 3, "gap": 20, "target": {"channel": 2, "die": 5},
              "members": [{"channel": 3, "die": 5, "parity": True}]}
    case["stripes"].append(second)
    built = Case(case)
    built.write(tmp_path)
    assert built.stripes[1].ptype in range(4)
    script = (tmp_path / "apb.txt").read_text().splitlines()
    assert "W a4 2 0" in script and "W ac 1 0" in script
    gaps = [[int(line.split()[0], 16)
             for line in (tmp_path / f"req{c}.txt").read_text().splitlines()] for c in range(4)]
    # the first stripe at 10, 20 and 30, the second at 50 and 70
    assert gaps == [[20, 10], [10], [70], [50]]
    assert sum(line["status"] == Status.PARITY for line in cpl_lines(tmp_path)) == 2

    second.update(ptype=2, prior=[1, 1, 1, 1])
    with pytest.raises(ValueError, match="other priors"):
        Case(case)
    second["prior"] = [4, 3, 2, 2]
    assert Case(case).prior[2] == (4, 3, 2, 2)


def two_codes(members, target, seed):
    """A stripe under a case that goes from 16 to 20 block rows and back."""
    case = description([(c, d) for c, d, _ in members], target=target[:2], seed=seed)
    table = case["stripes"][0]
    for page, (_, _, epoch) in zip(table["members"], members):
        page["epoch"] = epoch
    table["target"]["epoch"] = target[2]
    case.update(epoch_count=3, epochs=[{"code": "code_r20.txt"}, {"code": "code_r16.txt"}])
    return case


def lines_by_page(case, folder):
    """cpl.txt lines keyed by the (channel, die) of their page."""
    die = {(job.chan, job.index): job.request.die for job in case.jobs}
    return {(line["chan"], die[line["chan"], line["index"]]): line for line in cpl_lines(folder)}


def test_member_of_another_c_breaks_the_slot(tmp_path):
    case = Case(two_codes([(1, 0, 1), (2, 0, 1), (3, 0, 2)], (0, 0, 2), seed=5))
    case.write(tmp_path)
    lines = cpl_lines(tmp_path)
    assert len(lines) == 4
    pages = lines_by_page(case, tmp_path)
    breaker, target = pages[(3, 0)], pages[(0, 0)]
    assert breaker["epoch"] == 2 and breaker["flags"] == 4
    assert breaker["status"] in (Status.CLEAN, Status.HARD)
    assert target["status"] == Status.UNCORRECTABLE and target["flags"] == 4
    assert target["epoch"] == 2 and target["image"] == files.NO_IMAGE
    assert all(line["flags"] == 0 and line["epoch"] == 1 for page, line in pages.items()
               if page not in ((3, 0), (0, 0)))
    job = case.stripes[0].target_job
    reads = (tmp_path / "reads.txt").read_text().splitlines()
    assert not [r for r in reads if r.split()[:2] == [f"{job.chan:x}", f"{job.index:x}"]]
    assert (tmp_path / "stats.txt").read_text().strip()


def test_target_of_another_c_is_refused(tmp_path):
    case = Case(two_codes([(1, 0, 1), (2, 0, 1), (3, 0, 1)], (0, 0, 2), seed=6))
    case.write(tmp_path)
    pages = lines_by_page(case, tmp_path)
    target = pages.pop((0, 0))
    assert target["status"] == Status.UNCORRECTABLE and target["flags"] == 4
    assert all(line["flags"] == 0 for line in pages.values())
    assert case.stripes[0].accumulator is not None


def test_members_of_two_epochs_with_one_c_rebuild(tmp_path):
    members = [(1, 0, 3), (2, 0, 1), (3, 0, 1), (0, 1, 3)]
    case = Case(two_codes(members, (0, 0, 3), seed=7))
    case.write(tmp_path)
    target = lines_by_page(case, tmp_path)[(0, 0)]
    assert target["status"] == Status.PARITY and target["epoch"] == 3
    # the pages of epoch 1 lead the lists
    for chan in range(4):
        epochs = [job.epoch for job in case.jobs if job.chan == chan]
        assert epochs == sorted(epochs)
    item = case.stripes[0]
    assert item.failed == 0
    images = (tmp_path / "dram.hex").read_text().splitlines()
    image = images[target["image"] * 129:(target["image"] + 1) * 129]
    expected = encoder.columns_to_bytes(item.target_job.codeword[:129])
    assert image == files.image_lines(expected)
