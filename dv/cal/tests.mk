TESTS += tb_cal tb_cal_gap
tb_cal_TOP := tb_cal
tb_cal_F := dv/cal/tb.f
tb_cal_SEEDS := 1 2 3
tb_cal_ARGS := +data=$(CURDIR)/$(BUILD)/gen/tb_cal

# the next sample's first pair a few cycles after a good verdict
tb_cal_gap_TOP := tb_cal
tb_cal_gap_F := dv/cal/tb.f
tb_cal_gap_SEEDS := 1
tb_cal_gap_ARGS := +data=$(CURDIR)/$(BUILD)/gen/tb_cal_gap

# stimulus and expected values come from the reference model, one folder per seed
test-bench-tb_cal: $(BUILD)/gen/tb_cal/ops.stamp
test-bench-tb_cal_gap: $(BUILD)/gen/tb_cal_gap/ops.stamp

$(BUILD)/gen/tb_cal/ops.stamp: dv/cal/gen_cal.py $(wildcard dv/model/ugr_model/*.py)
	rm -rf $(BUILD)/gen/tb_cal
	python3 dv/cal/gen_cal.py $(BUILD)/gen/tb_cal $(tb_cal_SEEDS)
	touch $@

$(BUILD)/gen/tb_cal_gap/ops.stamp: dv/cal/gen_cal.py $(wildcard dv/model/ugr_model/*.py)
	rm -rf $(BUILD)/gen/tb_cal_gap
	python3 dv/cal/gen_cal.py --case gap $(BUILD)/gen/tb_cal_gap $(tb_cal_gap_SEEDS)
	touch $@

# the gate-level replay of ugr_cal runs tb_cal on its generated stimulus
ifeq ($(UNIT),ugr_cal)
gate: $(BUILD)/gen/tb_cal/ops.stamp
endif
