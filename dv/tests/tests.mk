# Top-level tests share one build of ugr_top_test. Each runs one case of dv/tests/cases through
# the reference model and one scenario of the test module, named by +test.
TOP_TESTS := clean hard retry_one retry_many erased uncorrectable bad_crc bf_pending_flip \
  dup_tag malformed stale sense_timeout axi_error full_buffer reset_traffic reset_first_cycle \
  random throughput throughput_short_tr latency stale_after_reset abort quiesce flush commit \
  commit_rate soft soft_commit soft_abort soft_fail soft_merge soft_throughput latency_soft \
  latency_soft_cluster soft_mixed history history_lru history_evict stats soft_page_types \
  soft_fail_refill history_order commit_code tag_handshake full_tags chan_meet history_clear \
  commit_shadow err_saturate cancel_cross quiesce_abort commit_cpl_hold xfer_multi \
  flush_live abort_enable commit_error retired_ahead
TOP_LONG_TESTS := throughput_long commit_rate_long
TOP_TESTS += latency_soft_four throughput_rated
TOP_TESTS += commit_ms_limit chan_idle abort_window
TOP_LONG_TESTS += soft_long_tr
TOP_TESTS += stripe_rebuild_odd stripe_rebuild_even stripe_assist_1 stripe_assist_2 \
  stripe_parity_miscorrect_odd stripe_parity_miscorrect_even stripe_errors stripe_reset \
  stripe_commit stripe_rebuild4 stripe_rated stripe_reopen stripe_abort_phases stripe_dup_die \
  stripe_close stripe_abort_target stripe_c_differs stripe_open_bind stripe_gen_wrap
TOP_TESTS += stripe_rebuild4_held
TOP_TESTS += cal_basic cal_p1 cal_p2 cal_skewed cal_aging cal_errors cal_throughput
TOP_TESTS += cancel_wrap cancel_wrap_abort cancel_late_abort cancel_late_flush
TOP_TESTS += flush_abort
# top_epoch_wrap runs alone under make test-wrap and after the long tests in make regress
TOP_WRAP_TESTS := epoch_wrap

# case, scenario and time limit where they differ from the test name and 300 s
top_throughput_short_tr_CASE := throughput
top_throughput_long_SCENARIO := throughput
top_throughput_long_TIMEOUT := 1800
top_commit_rate_long_SCENARIO := commit_rate
top_commit_rate_long_TIMEOUT := 3600
top_epoch_wrap_TIMEOUT := 172800
top_soft_mixed_SCENARIO := full_buffer
top_soft_abort_TIMEOUT := 600
top_soft_throughput_TIMEOUT := 600
top_latency_soft_TIMEOUT := 600
top_soft_fail_refill_TIMEOUT := 600
top_commit_shadow_TIMEOUT := 600
top_commit_cpl_hold_TIMEOUT := 600
top_latency_soft_four_TIMEOUT := 600
top_commit_ms_limit_TIMEOUT := 600
top_soft_long_tr_TIMEOUT := 3600
top_stripe_commit_TIMEOUT := 600
top_stripe_rebuild4_TIMEOUT := 600
top_stripe_rated_TIMEOUT := 600
top_stripe_rebuild4_held_TIMEOUT := 600
top_cal_basic_SCENARIO := cal
top_cal_p1_SCENARIO := cal
top_cal_p2_SCENARIO := cal
top_cal_skewed_SCENARIO := cal
top_cal_aging_SCENARIO := cal
top_cal_throughput_CASE := soft_throughput
top_cal_throughput_TIMEOUT := 600

TOP_BUILD := $(BUILD)/top
TOP_MODEL := env PYTHONPATH=dv/model python3 -m ugr_model.case

TESTS += $(addprefix top_,$(TOP_TESTS)) tb_selftest
tb_selftest_SEEDS := 1 2 3
# make test runs seed 1 of every top-level test, make regress seeds 2 and 3
TOP_SEEDS ?= 1
$(foreach test,$(TOP_TESTS),$(eval top_$(test)_SEEDS := $(TOP_SEEDS)))

# tests with the longest seeds start first, the rest follow in list order
TOP_SLOW := soft_fail_refill soft_abort latency_soft soft_commit commit_rate soft_throughput \
  cal_throughput \
  commit_code history_order latency_soft_cluster throughput throughput_short_tr soft_page_types \
  soft_mixed history_evict history_lru stripe_commit stripe_rebuild4 stripe_rated \
  stripe_rebuild4_held
TEST_FIRST += $(addprefix top_,$(filter $(TOP_TESTS),$(TOP_SLOW)) \
  $(filter-out $(TOP_SLOW),$(TOP_TESTS)))

.PHONY: top-build tb-selftest-build test-long test-wrap

top_case = $(TOP_MODEL) dv/tests/cases/top_$(or $(top_$(1)_CASE),$(1)).toml
top_limits = "$(or $(top_$(1)_TIMEOUT),300)" "+test=$(or $(top_$(1)_SCENARIO),$(1))"

# the builds draw on make's job server
top-build:
	+dv/tests/build.sh $(TOP_BUILD) dv/tests/top.f ugr_top_test

tb-selftest-build:
	+dv/tests/build.sh $(BUILD)/tb_selftest dv/tb/selftest.f ugr_tb_selftest

# every seed is a job of its own, and the cases are generated while the model builds
$(foreach test,$(TOP_TESTS),$(eval test-bench-top_$(test): \
  $(addprefix test-seed-top_$(test).,$(or $(top_$(test)_SEEDS),1))))
$(foreach test,$(TOP_TESTS),$(foreach seed,$(or $(top_$(test)_SEEDS),1), \
  $(eval test-seed-top_$(test).$(seed): test-case-top_$(test))))

test-case-top_%:
	dv/tests/run.sh case $(BUILD)/test/top_$* "$(call top_case,$*)"

test-seed-top_%: top-build
	dv/tests/run.sh seed $(BUILD)/test/top_$(basename $*) $(TOP_BUILD) \
	  $(call top_limits,$(basename $*)) $(subst .,,$(suffix $*))

# a test outside TOP_TESTS runs its seeds in one job
test-bench-top_%: top-build
	$(if $(filter $*,$(TOP_TESTS)),,dv/tests/run.sh case $(BUILD)/test/top_$* "$(call top_case,$*)")
	$(if $(filter $*,$(TOP_TESTS)),,dv/tests/run.sh seed $(BUILD)/test/top_$* $(TOP_BUILD) \
	  $(call top_limits,$*) $(call test_seeds,top_$*))

test-bench-tb_selftest: tb-selftest-build
	dv/tests/run.sh case $(BUILD)/test/tb_selftest "python3 dv/tb/selftest_case.py"
	dv/tests/run.sh seed $(BUILD)/test/tb_selftest $(BUILD)/tb_selftest 120 "" \
	  $(tb_selftest_SEEDS)

# seed 1 of each long test, results in $(BUILD)/test-long
long_set_test-long := $(TOP_LONG_TESTS)
long_set_test-wrap := $(TOP_WRAP_TESTS)

test-long test-wrap:
	rm -rf $(addprefix $(BUILD)/test-long/top_,$(long_set_$@))
	$(MAKE) --no-print-directory -j$(JOBS) -k BUILD=$(BUILD) \
	  $(addprefix test-long-top_,$(long_set_$@)) || true
	dv/scripts/summary.sh $(BUILD)/test-long dv/known_failing.txt \
	  $(addsuffix /1,$(addprefix top_,$(long_set_$@)))

test-long-top_%: top-build
	dv/tests/run.sh case $(BUILD)/test-long/top_$* "$(call top_case,$*)"
	dv/tests/run.sh seed $(BUILD)/test-long/top_$* $(TOP_BUILD) $(call top_limits,$*) 1
