# Top-level tests share one build of ugr_top_test. Each runs one case of dv/tests/cases through
# the reference model and one scenario of the test module, named by +test.
TOP_TESTS := clean hard retry_one retry_many erased uncorrectable bad_crc bf_pending_flip \
  dup_tag malformed stale sense_timeout axi_error full_buffer reset_traffic reset_first_cycle \
  random throughput throughput_short_tr latency stale_after_reset abort quiesce flush commit \
  commit_rate soft soft_commit soft_abort soft_fail soft_merge soft_throughput latency_soft \
  latency_soft_cluster soft_mixed history history_lru history_evict stats soft_page_types \
  soft_fail_refill history_order commit_code
TOP_LONG_TESTS := throughput_long commit_rate_long

# case, scenario and time limit where they differ from the test name and 300 s
top_throughput_short_tr_CASE := throughput
top_throughput_long_SCENARIO := throughput
top_throughput_long_TIMEOUT := 1800
top_commit_rate_long_SCENARIO := commit_rate
top_commit_rate_long_TIMEOUT := 3600
top_soft_mixed_SCENARIO := full_buffer
top_soft_abort_TIMEOUT := 600
top_soft_throughput_TIMEOUT := 600
top_latency_soft_TIMEOUT := 600
top_soft_fail_refill_TIMEOUT := 600

TOP_BUILD := $(BUILD)/top
TOP_MODEL := env PYTHONPATH=dv/model python3 -m ugr_model.case

TESTS += $(addprefix top_,$(TOP_TESTS)) tb_selftest
tb_selftest_SEEDS := 1 2 3
$(foreach test,$(TOP_TESTS),$(eval top_$(test)_SEEDS := 1 2 3))

.PHONY: top-build tb-selftest-build test-long

top-build:
	dv/tests/build.sh $(TOP_BUILD) dv/tests/top.f ugr_top_test

tb-selftest-build:
	dv/tests/build.sh $(BUILD)/tb_selftest dv/tb/selftest.f ugr_tb_selftest

test-bench-top_%: top-build
	dv/tests/run.sh $(BUILD)/test/top_$* $(TOP_BUILD) \
	  "$(TOP_MODEL) dv/tests/cases/top_$(or $(top_$*_CASE),$*).toml" "$(or $(top_$*_TIMEOUT),300)" \
	  "+test=$(or $(top_$*_SCENARIO),$*)" $(call test_seeds,top_$*)

test-bench-tb_selftest: tb-selftest-build
	dv/tests/run.sh $(BUILD)/test/tb_selftest $(BUILD)/tb_selftest \
	  "python3 dv/tb/selftest_case.py" 120 "" $(tb_selftest_SEEDS)

test-long:
	rm -rf $(BUILD)/test-long
	$(MAKE) --no-print-directory -j$(JOBS) -k BUILD=$(BUILD) \
	  $(addprefix test-long-top_,$(TOP_LONG_TESTS)) || true
	dv/scripts/summary.sh $(BUILD)/test-long dv/known_failing.txt \
	  $(addsuffix /1,$(addprefix top_,$(TOP_LONG_TESTS)))

test-long-top_%: top-build
	dv/tests/run.sh $(BUILD)/test-long/top_$* $(TOP_BUILD) \
	  "$(TOP_MODEL) dv/tests/cases/top_$(or $(top_$*_CASE),$*).toml" "$(or $(top_$*_TIMEOUT),300)" \
	  "+test=$(or $(top_$*_SCENARIO),$*)" 1
