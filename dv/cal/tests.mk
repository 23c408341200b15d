TESTS += tb_cal
tb_cal_TOP := tb_cal
tb_cal_F := dv/cal/tb.f
tb_cal_SEEDS := 1 2 3
tb_cal_ARGS := +data=$(CURDIR)/$(BUILD)/gen/tb_cal

# stimulus and expected values come from the reference model, one folder per seed
test-bench-tb_cal: $(BUILD)/gen/tb_cal/ops.stamp

$(BUILD)/gen/tb_cal/ops.stamp: dv/cal/gen_cal.py $(wildcard dv/model/ugr_model/*.py)
	rm -rf $(BUILD)/gen/tb_cal
	python3 dv/cal/gen_cal.py $(BUILD)/gen/tb_cal $(tb_cal_SEEDS)
	touch $@
