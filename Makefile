SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

BUILD := build
JOBS ?= $(shell nproc)

# lint runs: build:top[:NAME=value,...] over rtl/<build>.f and rtl/<build>_chk.f
# A list in rtl/ that no run names is linted with the top named after it.
LINT_RUNS ?= \
  ugr_ram:ugr_ram_sp \
  ugr_ram:ugr_ram_sp:WIDTH=72,DEPTH=300 \
  ugr_ram:ugr_ram_sp:WIDTH=256,DEPTH=512 \
  ugr_ram:ugr_ram_1r1w \
  ugr_ram:ugr_ram_1r1w:WIDTH=100,DEPTH=200 \
  ugr_ram:ugr_reset_sync

# elaboration: one file list, tops as top[:NAME=value,...], the whole design once it has a list
ELAB_WRAPPERS := \
  ugr_ram_sp \
  ugr_ram_sp:WIDTH=72,DEPTH=300 \
  ugr_ram_sp:WIDTH=256,DEPTH=512 \
  ugr_ram_1r1w \
  ugr_ram_1r1w:WIDTH=100,DEPTH=200 \
  ugr_reset_sync
ELAB_F ?= $(firstword $(wildcard rtl/ugr_top.f) rtl/ugr_ram.f)
ELAB_TOPS ?= $(if $(filter rtl/ugr_top.f,$(ELAB_F)),ugr_top,$(ELAB_WRAPPERS))

# synthesis and layout of one unit
UNIT ?= ugr_seq
SYN_F ?= $(firstword $(wildcard rtl/$(UNIT).f syn/$(UNIT).f rtl/ugr_top.f) rtl/ugr_ram.f)
SYN_PARAMS ?=

# A synthesis wrapper in syn/ joins units as ugr_top does, and its own script reports the paths
# between them (make synth UNIT=ugr_verify_xor).
SYN_CROSS ?= $(wildcard syn/$(UNIT).tcl)

# Simulation tests. Each dv/<bench>/tests.mk adds its bench:
#   TESTS += <bench>
#   <bench>_TOP := top module
#   <bench>_SEEDS := 1 2 3
#   <bench>_F := file list (default dv/<bench>/tb.f)
#   <bench>_FLAGS := extra Verilator flags, <bench>_ARGS := plusargs
#   (each seed runs in its own folder, so paths in plusargs start from $(CURDIR))
#   <bench>_WAIVE := Verilator warnings turned off, each with its reason
#   <bench>_TIMEOUT := seconds per run (default 600)
#   TEST_FIRST += <bench> starts it ahead of the others, for a long build or long seeds
#   <bench>_OPT := C++ optimization level (default UNIT_OPT, empty for Verilator's own)
# dv/scripts/verdict.sh decides a run: it passes when it exits 0 and prints a PASS line and no
# %Error, FAIL or ERROR line. A bench target exits 1 when a seed fails.
TESTS :=
TEST_SELECT ?= %
include $(sort $(wildcard dv/*/tests.mk))
TESTS := $(filter $(TEST_SELECT),$(TESTS))

PYTEST_FILES := $(sort $(shell find . \( -path ./build -o -path ./.git \) -prune -o \
  -name 'test_*.py' -print | sed 's|^\./||'))

test_file_list = $(or $($(1)_F),dv/$(1)/tb.f)

# Unit benches compile at -O0, because their seeds run for seconds and the build takes most of
# their time. A level already in the environment, as the mutant runs set it, wins.
UNIT_OPT := -O0
test_opt = $(if $(filter undefined,$(origin $(1)_OPT)),$(UNIT_OPT),$($(1)_OPT))
test_seeds = $(or $($(1)_SEEDS),1)
SEED_NAMES := $(foreach bench,$(TESTS),$(foreach seed,$(call test_seeds,$(bench)),$(bench)/$(seed)))
TEST_PYTEST ?= yes
TEST_NAMES := $(SEED_NAMES) $(if $(TEST_PYTEST), \
  $(if $(PYTEST_FILES),$(addprefix pytest/,$(PYTEST_FILES)),pytest/none) codegen)

# Every simulation build carries line and user coverage, so make coverage reads the runs of make
# test instead of running them again. An empty COVERAGE_FLAGS gives plain builds.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
export COVERAGE_FLAGS

.PHONY: help lint format test test-run elab synth pnr mutants regress clean

help:
	@echo "make lint      Verilator -Wall, slang and Verible format check"
	@echo "make format    apply verible-verilog-format to rtl/ and dv/"
	@echo "make test      simulation tests, pytest and the code generator check, summary in build/test"
	@echo "make elab      Yosys elaboration of ELAB_F, fails on latches, loops and bad nets"
	@echo "make synth     OpenROAD synthesis and slow-corner timing of UNIT (default ugr_seq)"
	@echo "make pnr       OpenROAD flow of UNIT through routing"
	@echo "make gate      Icarus replay of the UNIT testbench on its netlist from unknown values"
	@echo "make formal    SymbiYosys proofs of the tag table and the epoch handover"
	@echo "make coverage  line, branch and cover-point coverage of the make test runs"
	@echo "make mutants   apply dv/mutants/mutants.tsv to copies and run their tests"
	@echo "make regress   the seeds, long tests and epoch-wrap test that CI leaves out"
	@echo "make test-long the long tests alone, which make regress also runs"
	@echo "make test-wrap top_epoch_wrap alone, which make regress runs with a two-hour limit"
	@echo "make accuracy  correction limits of the min-sum, sum-product and parity-assisted models"
	@echo "make floor     min-sum failures below the correction limit"
	@echo "make clean     remove build/"

lint:
	dv/scripts/lint.sh $(LINT_RUNS)

format:
	find rtl dv -name '*.sv' -print0 | xargs -0 -r verible-verilog-format --inplace

test:
	rm -rf $(BUILD)/test
	$(MAKE) --no-print-directory -j$(JOBS) -k test-run || true
	mkdir -p $(BUILD)/test
	dv/scripts/summary.sh $(BUILD)/test dv/known_failing.txt $(TEST_NAMES) | tee $(BUILD)/test/summary.txt

test_order = $(filter $(1),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(1))

test-run: $(addprefix test-bench-,$(call test_order,$(TESTS))) $(if $(TEST_PYTEST), \
  $(if $(PYTEST_FILES),$(addprefix test-pytest/,$(PYTEST_FILES)),test-pytest/none) test-codegen)

test-bench-%:
	+SIM_OPT="$${SIM_OPT-$(call test_opt,$*)}" dv/scripts/sim.sh $(BUILD)/test/$* \
	  "$(call test_file_list,$*)" "$($*_TOP)" \
	  "$(or $($*_TIMEOUT),600)" "$($*_FLAGS)" "$($*_WAIVE)" "$($*_ARGS)" $(call test_seeds,$*)

test-pytest/none:
	dv/scripts/pytest.sh $(BUILD)/test/pytest/none

test-pytest/%:
	dv/scripts/pytest.sh $(BUILD)/test/pytest/$* $*

# the committed code files and constant table against the code generator
.PHONY: test-codegen
test-codegen:
	rm -rf $(BUILD)/test/codegen
	mkdir -p $(BUILD)/test/codegen
	if (cd dv/model && python3 -m ugr_model.codegen --check) </dev/null \
	  >$(BUILD)/test/codegen/run.log 2>&1; then \
	  echo PASS >$(BUILD)/test/codegen/result; \
	else \
	  echo "FAIL generated files differ, see $(BUILD)/test/codegen/run.log" \
	    >$(BUILD)/test/codegen/result; \
	  exit 1; \
	fi

elab:
	dv/scripts/elab.sh $(BUILD)/elab $(ELAB_F) $(ELAB_TOPS)

synth:
	$(if $(filter ugr_top,$(UNIT)),syn/top.sh $(BUILD)/syn/$(UNIT),UGR_CROSS_SCRIPT=$(SYN_CROSS) syn/flow.sh synth $(BUILD)/syn/$(UNIT) $(UNIT) $(SYN_F) $(SYN_PARAMS))

pnr:
	syn/flow.sh pnr $(BUILD)/syn/$(UNIT) $(UNIT) $(SYN_F) $(SYN_PARAMS)

# The netlist of make synth, which runs first, or NETLIST replays GATE_CYCLES cycles of its unit
# testbench from unknown flop values and is compared with the rtl outputs of the same run (0
# replays all).
GATE_BENCH_ugr_intake := intake
GATE_BENCH_ugr_regs := regs
GATE_BENCH_ugr_out := tb_out
GATE_BENCH_ugr_code := code
GATE_BENCH_ugr_track := track
GATE_BENCH_ugr_llr := sbuf
GATE_BENCH_ugr_xor := tb_xor
GATE_BENCH_ugr_cal := tb_cal
GATE_CYCLES_ugr_intake := 0
GATE_CYCLES_ugr_regs := 0
GATE_CYCLES_ugr_out := 0
GATE_CYCLES_ugr_llr := 0
GATE_CYCLES_ugr_xor := 0
GATE_CYCLES_ugr_code := 20000
GATE_CYCLES ?= $(or $(GATE_CYCLES_$(UNIT)),20000)
NETLIST ?= $(BUILD)/syn/$(UNIT)/results/asap7/$(UNIT)/base/1_2_yosys.v
gate_bench = $(GATE_BENCH_$(UNIT))

.PHONY: gate
gate:
	$(if $(filter file,$(origin NETLIST)),UGR_CROSS_SCRIPT=$(SYN_CROSS) syn/flow.sh synth $(BUILD)/syn/$(UNIT) $(UNIT) $(SYN_F) $(SYN_PARAMS))
	dv/gate/run.sh $(BUILD)/gate/$(UNIT) $(UNIT) $(NETLIST) "$(call test_file_list,$(gate_bench))" \
	  "$($(gate_bench)_TOP)" "$($(gate_bench)_FLAGS)" "$($(gate_bench)_WAIVE)" \
	  "$($(gate_bench)_ARGS)" $(GATE_CYCLES)

MUTANT_SET ?= all

mutants:
	MUTANT_SET=$(MUTANT_SET) dv/mutants/run.sh $(BUILD)/mutants $(BUILD)/test

# What CI leaves out because it would take a two-core machine past the CI time limit: seeds 2 and
# 3 of the top-level tests, the long tests and top_epoch_wrap. Every part runs and reports, and
# any failure fails the target.
REGRESS := $(BUILD)/regress
# top_epoch_wrap took 4,688 s of simulation on a loaded eight-core machine (3,224 s of CPU), so its
# limit leaves half as much again
REGRESS_WRAP_TIMEOUT := 7200

regress:
	status=0; \
	$(MAKE) --no-print-directory test BUILD=$(REGRESS) TOP_SEEDS="2 3" TEST_SELECT="top_%" \
	  TEST_PYTEST= COVERAGE_FLAGS= || status=1; \
	$(MAKE) --no-print-directory test-long BUILD=$(REGRESS) COVERAGE_FLAGS= || status=1; \
	$(MAKE) --no-print-directory test-wrap BUILD=$(REGRESS) COVERAGE_FLAGS= \
	  top_epoch_wrap_TIMEOUT=$(REGRESS_WRAP_TIMEOUT) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

.PHONY: formal
formal:
	dv/formal/run.sh $(BUILD)/formal

# coverage of the last make test, which runs first when there is none
.PHONY: coverage
coverage:
	if [[ ! -f $(BUILD)/test/summary.txt ]]; then $(MAKE) --no-print-directory test || true; fi
	dv/scripts/coverage.sh $(BUILD)/test dv/coverage/exclusions.txt \
	  dv/coverage/cover_points.txt dv/known_failing.txt $(SEED_NAMES)

# correction limits of the soft decoders, plain and parity-assisted, not part of CI
.PHONY: accuracy
accuracy:
	mkdir -p $(BUILD)/accuracy
	PYTHONPATH=dv/model python3 -m ugr_model.accuracy $(ACCURACY_ARGS) | tee $(BUILD)/accuracy/report.txt

# min-sum failures at 0.7, 0.8 and 0.9 of the limit's raw bit error rate, not part of CI
.PHONY: floor
floor:
	mkdir -p $(BUILD)/floor
	PYTHONPATH=dv/model python3 -m ugr_model.floor $(FLOOR_ARGS) | tee $(BUILD)/floor/report.txt
