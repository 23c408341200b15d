import copy
import dataclasses

import numpy as np

from . import cal, encoder, files, regs
from .escalation import Status
from .pkg import const

CAL_KEYS = {"enable", "k", "age", "scale", "min", "apply", "clear"}
SKEW_ONE_RATE = 1 / 64


def skewed_info(rng):
    """Information bytes that are mostly zeros, with a good CRC."""
    bits = (rng.random(encoder.CRC_OFFSET * 8) < SKEW_ONE_RATE).astype(np.uint8)
    return encoder.with_crc(np.packbits(bits, bitorder="little").tobytes())


@dataclasses.dataclass
class CalSettings:
    enable: bool = True
    k: int = 0
    age: int = cal.AGE_DEFAULT
    scale: int = cal.SCALE_DEFAULT
    minimum: int = 1
    apply: int = (1 << const("NUM_PTYPES")) - 1
    clear: int = 0

    @classmethod
    def parse(cls, table):
        unknown = set(table) - CAL_KEYS
        if unknown:
            raise ValueError(f"unknown cal keys: {sorted(unknown)}")
        item = cls(enable=bool(table.get("enable", True)), k=int(table.get("k", 0)),
                   age=int(table.get("age", cal.AGE_DEFAULT)),
                   scale=int(table.get("scale", cal.SCALE_DEFAULT)),
                   minimum=int(table.get("min", 1)),
                   apply=int(table.get("apply", (1 << const("NUM_PTYPES")) - 1)),
                   clear=int(table.get("clear", 0)))
        if not cal.AGE_MIN <= item.age <= cal.AGE_MAX:
            raise ValueError("W outside 16 to 31")
        if not 0 <= item.scale < 1 << const("CAL_SCALE_W"):
            raise ValueError("CAL_SCALE outside its field")
        if not 1 <= item.minimum < 1 << const("CAL_MIN_W"):
            raise ValueError("CAL_MIN outside 1 to 2^24 - 1")
        if not 0 < item.apply < 1 << const("NUM_PTYPES"):
            raise ValueError("an apply mask outside 1 to 15")
        if not 0 <= item.clear < 1 << const("NUM_PTYPES"):
            raise ValueError("a clear mask outside 0 to 15")
        return item

    def lines(self):
        ctrl = (int(self.enable) << const("UGR_CAL_CTRL_ENABLE_LSB")
                | self.k << const("UGR_CAL_CTRL_K_LSB")
                | self.age << const("UGR_CAL_CTRL_AGE_LSB"))
        return [regs.write(const("UGR_REG_CAL_SCALE"), self.scale),
                regs.write(const("UGR_REG_CAL_MIN"), self.minimum),
                regs.write(const("UGR_REG_CAL_CTRL"), ctrl)]


def sampled(done):
    """A job whose stage-S decode ran, so that it loaded ugr_ms."""
    return any(stage == "S" and not isinstance(result, str) for stage, _, result in done.stages)


class Calibration:
    """Expected histogram, fit and flags of a case whose jobs run one at a time at K = 0.

    Epoch 1 jobs are sampled, the rows are fitted into the shadow and committed as epoch 2, and
    the epoch 2 jobs decode with the fitted rows and are sampled in turn.
    """

    def __init__(self, case, settings):
        self.case = case
        self.settings = settings
        chans = {job.chan for job in case.jobs}
        if settings.k != 0 or len(chans) != 1:
            raise ValueError("a calibration case runs its jobs on one channel at K = 0")
        (self.chan,) = chans
        shares = case.description.get("tag_share")
        if shares is None or shares[self.chan] != 1:
            raise ValueError("a calibration case gives its channel one tag, so that every job "
                             "completes before the next is taken")
        if "llr" not in case.description or "soft" not in case.description:
            raise ValueError("a calibration case writes its LLR and LLR_CFG shadow")
        if case.epoch_count != 2 or len(case.later_tables) != 1:
            raise ValueError("a calibration case has epoch 1 and the fitted epoch 2")
        if any(job.epoch not in (1, 2) for job in case.jobs):
            raise ValueError("every job of a calibration case names epoch 1 or 2")
        numbers = [job.epoch for job in case.jobs]
        if numbers != sorted(numbers) or 2 not in numbers:
            raise ValueError("the epoch 2 jobs follow every epoch 1 job")
        self.hold = numbers.index(2)

        # epoch 1 outcomes, samples in completion order
        self.histogram = cal.Histogram(settings.age)
        for job in case.jobs[:self.hold]:
            if job.first_run is None:
                job.first_run = case.run(job, 1, None)
            self.take(job, job.first_run)
        self.before = copy.deepcopy(self.histogram)

        # the fit of the bins read just before CAL_APPLY, committed as epoch 2
        retry, estimator, soft, llr = case.tables
        self.fit = cal.fit(self.histogram, settings.apply, soft, settings.scale,
                           settings.minimum)
        self.shadow = tuple(tuple(self.fit.rows.get((ptype, bucket), llr[ptype][bucket])
                                  for bucket in range(const("NUM_BUCKETS")))
                            for ptype in range(const("NUM_PTYPES")))
        case.later_tables[0] = (retry, estimator, soft, self.shadow)
        for job in case.jobs[self.hold:]:
            job.first_run = None

    def take(self, job, done):
        """Sample of a job that loaded ugr_ms: added when it succeeded, else dropped.

        A failed soft decode is dropped whether its completion came with a failed verdict or
        with none, and an aborted sample ends with neither counter moved.
        """
        if not self.settings.enable or not sampled(done):
            return 0
        if done.status == Status.ABORTED:
            self.histogram.end_sample(done.status)
            return 0
        if done.status != Status.SOFT:
            self.histogram.drop_sample()
            return 0
        request = job.request
        pairs, step = self.case.tables_of(job.epoch)[2][request.ptype]
        counts = cal.sample_counts(done.soft_regions, done.final_word,
                                   self.case.matrix_of(job.epoch).cols)
        outcome = self.histogram.add_sample(request.ptype, request.bucket, counts, True, pairs,
                                            step)
        return int(outcome == "added")

    def flags(self, results):
        """calibrated of every job's completion, and the histogram after the last job."""
        self.histogram = cal.Histogram(self.settings.age)
        calibrated = {}
        for index, (job, by_table) in enumerate(results):
            (done,) = by_table.values()
            calibrated[id(job)] = self.take(job, done)
            if index == self.hold - 1 and not np.array_equal(self.histogram.bins,
                                                             self.before.bins):
                raise ValueError("the epoch 1 samples differ between two runs of the model")
        self.after = self.histogram
        return calibrated

    def write(self, out):
        settings = self.settings
        files.write_lines(out / "cal_plan.txt", [
            f"{self.chan:x} {self.hold:x} {settings.apply:x} {self.fit.rows_written:x} "
            f"{self.fit.rows_skipped:x} {self.fit.ptypes_skipped_mask:x} {settings.clear:x}"])
        cleared = copy.deepcopy(self.after)
        cleared.clear([p for p in range(const("NUM_PTYPES")) if settings.clear >> p & 1])
        for name, histogram in (("before", self.before), ("end", self.after),
                                ("cleared", cleared)):
            files.write_lines(out / f"cal_bins_{name}.txt", bin_lines(histogram))
            files.write_lines(out / f"cal_state_{name}.txt", state_lines(histogram))
        mask = (1 << const("LLR_W")) - 1
        files.write_lines(out / "cal_llr.txt", [
            f"{cal.row_index(ptype, bucket):x} "
            + " ".join(f"{value & mask:02x}" for value in self.shadow[ptype][bucket])
            for ptype in range(const("NUM_PTYPES")) for bucket in range(const("NUM_BUCKETS"))])
        files.write_lines(out / "cal_commit.txt",
                          [files.script_line(op) for op in regs.commit_lines(2)])


def bin_lines(histogram):
    return [f"{row:x} " + " ".join(f"{int(value):x}" for value in histogram.bins[row])
            for row in range(cal.ROWS)]


def state_lines(histogram):
    lines = [f"{histogram.added:x} {histogram.dropped:x}"]
    for record in histogram.records:
        lines.append(f"{int(record.valid):x} {record.pairs:x} {record.step:x}")
    return lines
