import argparse
import dataclasses
import pathlib
import sys
import tomllib

import numpy as np

from . import cells, encoder, files, regs, voltage
from .bf import BfSettings, decode
from .cells import WL_CELLS
from .code import BaseMatrix, LIFT
from .codegen import CASES
from .escalation import Completion, Epoch, Request, Status, history_offsets, run_job
from .pkg import const

DEFAULT_CODE = "code_r16.txt"
DATA_BASE = 0x10_0000_0000
META_BASE = 0x20_0000_0000
HOPELESS_SIGMA = 48.0
ERASED_THRESH_RESET = 256
DECODE_BATCH = 128
KINDS = ("noise", "clean", "errors", "retry", "erased", "bad_crc", "hopeless")
CASE_KEYS = {"seed", "code", "program_code", "erased_threshold", "bf", "cells", "retry", "jobs",
             "epochs", "epoch_count", "tag_share"}
JOB_KEYS = {"channel", "kind", "count", "ptype", "bucket", "gap", "errors", "row", "fail_reads",
            "abort"}
EPOCH_KEYS = {"retry"}


def retry_table(description):
    rows = description.get("retry", {}).get("rows", [[], [], [], []])
    return tuple(tuple(tuple(int(o) for o in row) for row in table) for table in rows)


def aborted(request, number):
    """An aborted job: the steps and offsets depend on when the abort came."""
    return Completion(tag=request.tag, status=Status.ABORTED, epoch=number)


def load_matrix(name):
    return BaseMatrix.from_text((CASES / name).read_text())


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


class Case:
    def __init__(self, description):
        unknown = set(description) - CASE_KEYS
        unknown |= {key for group in description.get("jobs", []) for key in group} - JOB_KEYS
        unknown |= {key for table in description.get("epochs", []) for key in table} - EPOCH_KEYS
        if unknown:
            raise ValueError(f"unknown case keys: {sorted(unknown)}")
        self.description = description
        self.seed = int(description.get("seed", 1))
        self.code_name = description.get("code", DEFAULT_CODE)
        self.matrix = load_matrix(self.code_name)
        self.default_matrix = load_matrix(DEFAULT_CODE)
        bf_cfg = description.get("bf", {})
        self.bf = BfSettings(thresholds=tuple(bf_cfg.get("thresholds", BfSettings.thresholds)),
                             weight=bf_cfg.get("weight", BfSettings.weight),
                             iter_limit=bf_cfg.get("iter_limit", BfSettings.iter_limit))
        self.retry = retry_table(description)
        self.later_retry = [retry_table(table) for table in description.get("epochs", [])]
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
        if self.matrix.limit_errors() or self.bf.errors():
            raise ValueError("a commit would refuse this code or these settings")
        self.epoch = self.epoch_of(1)
        self.jobs = []
        self.wordlines = [dict() for _ in range(const("NUM_CHANS"))]
        self._build_jobs()

    def retry_of(self, number):
        """Retry tables of an epoch; epochs after the first cycle through the epochs list."""
        if number <= 1:
            return self.retry
        return self.later_retry[(number - 2) % len(self.later_retry)]

    def epoch_of(self, number):
        return Epoch(number=number, code=self.matrix, bf=self.bf, retry=self.retry_of(number))

    def _rng(self, *keys):
        return np.random.default_rng(np.random.SeedSequence([self.seed, *keys]))

    def _build_jobs(self):
        groups = self.description.get("jobs", [])
        channels = sorted({int(group.get("channel", 0)) for group in groups}) or [0]
        shares = self.description.get("tag_share")
        if shares is None:
            shares = [const("NUM_TAGS") // len(channels) if c in channels else 0
                      for c in range(const("NUM_CHANS"))]
        if len(shares) != const("NUM_CHANS") or sum(shares) > const("NUM_TAGS") or any(
                shares[c] < 1 for c in channels):
            raise ValueError(f"tag_share {shares} does not fit the tags")
        first_tag = [sum(shares[:c]) for c in range(const("NUM_CHANS"))]
        counts = [0] * const("NUM_CHANS")
        for group_index, group in enumerate(groups):
            kind = group.get("kind", "noise")
            if kind not in KINDS:
                raise ValueError(f"unknown job kind {kind}")
            chan = int(group.get("channel", 0))
            for _ in range(int(group.get("count", 1))):
                n = counts[chan]
                counts[chan] += 1
                rng = self._rng(chan, n)
                ptype = int(group["ptype"]) if "ptype" in group else int(rng.integers(4))
                bucket = int(group.get("bucket", 0))
                wl = cells.wordline_of(int(rng.integers(1 << const("PAGE_W"))))
                request = Request(tag=first_tag[chan] + n % shares[chan],
                                  die=n % 8, plane=(n >> 3) & 3, block=0x100 + (n >> 5),
                                  page=wl * 4 + ptype, ptype=ptype, bucket=bucket)
                job = Job(chan=chan, index=n, gap=int(group.get("gap", 0)), request=request,
                          kind=kind, fail_reads=frozenset(int(k) for k in group.get("fail_reads", [])),
                          abort=bool(group.get("abort", False)))
                job.voltages = self._wordline(job, group, rng)
                key = (request.die, request.plane, request.block, wl)
                self.wordlines[chan][key] = job.voltages
                self.jobs.append(job)

    def _wordline(self, job, group, rng):
        request = job.request
        bits = self.matrix.bits
        if job.kind == "erased":
            return voltage.erased(rng, self.cell_model)

        # the requested page holds a codeword, the other pages random data
        pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(cells.NUM_PTYPES)]
        info = encoder.random_info(rng, good_crc=job.kind != "bad_crc")
        pages[request.ptype][:bits] = encoder.encode(self.matrix, info).reshape(-1)
        states = voltage.states_of(pages)

        if job.kind == "noise":
            return voltage.program(states, self.cell_model, request.bucket, rng)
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

    def read_page(self, job, first=0):
        """Reader of the job's page; read number first + k of the job fails when listed."""
        bits = self.matrix.bits
        count = [first]

        def read(offsets):
            number = count[0]
            count[0] += 1
            if number in job.fail_reads:
                return None
            return cells.sense(job.voltages[:bits], job.request.ptype, offsets).reshape(-1, LIFT)
        return read

    def run(self, job, number, stage_h):
        """Completion of a job that captured epoch number."""
        if 0 in job.fail_reads:
            return run_job(job.request, self.epoch_of(number), self.read_page(job),
                           self.erased_threshold)
        return run_job(job.request, self.epoch_of(number), self.read_page(job, first=1),
                       self.erased_threshold, stage_h=stage_h)

    def stage_h_outcomes(self):
        """Stage-H decodes of every job, run in batches because most jobs end there."""
        outcomes = []
        for first in range(0, len(self.jobs), DECODE_BATCH):
            jobs = self.jobs[first:first + DECODE_BATCH]
            pages = np.stack([cells.sense(job.voltages[:self.matrix.bits], job.request.ptype,
                                          history_offsets(job.request)).reshape(-1, LIFT)
                              for job in jobs])
            result = decode(self.matrix, pages, self.bf, erase_check=True,
                            erased_threshold=self.erased_threshold)
            outcomes += [result.item(i) for i in range(len(jobs))]
        return outcomes

    def script(self):
        lines = regs.init_lines() + regs.base_lines(DATA_BASE, META_BASE)
        if self.erased_threshold != ERASED_THRESH_RESET:
            lines.append(regs.write(const("UGR_REG_ERASED_THRESH"), self.erased_threshold))
        lines += self.retry_lines(1)
        if self.description.get("program_code", False):
            lines += regs.code_lines(self.matrix)
        elif self.code_name != DEFAULT_CODE:
            lines += regs.code_lines(self.matrix, self.default_matrix)
        lines += regs.bf_lines(self.bf)
        lines += regs.commit_lines(self.epoch.number)
        used = sorted({job.chan for job in self.jobs}) or [0]
        lines += regs.enable_lines(used)
        lines.append(regs.go())
        return lines

    def write(self, out):
        out = pathlib.Path(out)
        out.mkdir(parents=True, exist_ok=True)
        for chan in range(const("NUM_CHANS")):
            wordlines = sorted(self.wordlines[chan].items())
            files.write_array(out / f"array{chan}.idx", out / f"array{chan}.hex", wordlines)
            files.write_lines(out / f"req{chan}.txt",
                              [files.request_line(job.gap, job.request)
                               for job in self.jobs if job.chan == chan])
        files.write_lines(out / "apb.txt", [files.script_line(op) for op in self.script()])
        for number in range(2, self.epoch_count + 1):
            files.write_lines(out / f"epoch{number}.txt",
                              [files.script_line(op) for op in self.retry_lines(number)])

        expected = []
        reads = []
        images = []
        failing = []
        for job, stage_h in zip(self.jobs, self.stage_h_outcomes()):
            outcomes = {}
            image_of = {}
            for number in range(1, self.epoch_count + 1):
                # epochs with equal tables give equal outcomes
                key = id(self.retry_of(number))
                if key not in outcomes:
                    outcomes[key] = self.run(job, number, stage_h)
                completion = dataclasses.replace(outcomes[key], epoch=number)
                if completion.info is not None and key not in image_of:
                    image_of[key] = len(images) // files.IMAGE_WORDS
                    images += files.image_lines(completion.info)
                image = image_of.get(key, files.NO_IMAGE)
                expected.append(files.completion_line(job.chan, job.index, completion, image))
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

    def retry_lines(self, number):
        """Shadow writes that hold the retry tables of epoch number."""
        lines = []
        for ptype, rows in enumerate(self.retry_of(number)):
            for row, offsets in enumerate(rows):
                lines.append(regs.retry_row(ptype, row, offsets))
            lines.append(regs.retry_cfg(ptype, len(rows)))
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
