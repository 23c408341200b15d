TESTS += tb_ms
tb_ms_TOP := tb_ms
tb_ms_F := dv/ms/tb.f
tb_ms_SEEDS := 1 2 3
tb_ms_ARGS := +data=$(CURDIR)/$(BUILD)/gen/tb_ms
tb_ms_TIMEOUT := 480
# the seeds run five times longer at -O0
tb_ms_OPT :=

# expected results come from the reference model
test-bench-tb_ms: $(BUILD)/gen/tb_ms/jobs.txt

$(BUILD)/gen/tb_ms/jobs.txt: dv/ms/gen_ms.py $(wildcard dv/model/ugr_model/*.py)
	python3 dv/ms/gen_ms.py $(BUILD)/gen/tb_ms
