TESTS += tb_bf
tb_bf_TOP := tb_bf
tb_bf_F := dv/bf/tb.f
tb_bf_SEEDS := 1 2 3
tb_bf_ARGS := +data=$(CURDIR)/$(BUILD)/gen/tb_bf
tb_bf_TIMEOUT := 900

# expected results come from the reference model
test-bench-tb_bf: $(BUILD)/gen/tb_bf/jobs.txt

$(BUILD)/gen/tb_bf/jobs.txt: dv/bf/gen_bf.py $(wildcard dv/model/ugr_model/*.py)
	python3 dv/bf/gen_bf.py $(BUILD)/gen/tb_bf
