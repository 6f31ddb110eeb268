# top-level testbench: make test runs the suite, make gen rebuilds the stimulus
ROOT := $(abspath ..)
# RTL_ROOT may point at another copy of rtl/ and dv/models/ (for example an exported commit)
RTL_ROOT ?= $(ROOT)
# a relative build folder is taken from the repository root, as make test runs from there
TB_BUILD ?= $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(or $(BUILD),build))/tb
JOBS ?= $(shell nproc)
SEED ?= 1

SMALL_TESTS := basic pairs latency errors reset abort abortbuf straddle sametime skew opposite \
               stall drain heartbeat heartlost reqlat recover lost bigfill session registers \
               regmap late
LARGE_TESTS := throughput large_fill_past_n large_hole_overtaken large_covered_head \
               line_pair_move_large
REVIEW_TESTS := review_sr1 review_sr2 review_sr2lost review_sr3 review_sr4 review_sr5 review_sr6 \
                review_model_1 review_model_2 review_model_3 review_model_4 review_model_5 \
                review_model_6 review_model_7
BUFFER_TESTS := buffer_quota buffer_retry buffer_holdtimer buffer_pages buffer_rate \
                buffer_txstall buffer_partial buffer_full buffer_alldrain buffer_disable \
                buffer_counters
RULE_TESTS := review_sr6_96 review_sr6_512 review_sr6_stall session_afirst session_bfirst \
              session_heartbeat buffer_reenable reset_first
DRAIN_TESTS := drain_alternate drain_trim drain_backlog drain_lists
HAZARD_TESTS := hazard_latency hazard_tail hazard_quota hazard_quotabad hazard_epoch \
                hazard_epochfill hazard_sessions abort_hole_copy
COVER_TESTS := cover_reqvlan cover_rules cover_withdraw cover_pressure cover_lines cover_holes
SURVIVOR_TESTS := out_offer_stalled trim_straddle_inflight trim_straddle_serial loss_behind_backlog \
                  append_abort_replay request_burst line_ctrl_enable session_readback
EDGE_TESTS := edge_wrap edge_bigjump edge_sizes edge_match edge_recfcs edge_dr1 edge_dr2 edge_reset \
              edge_lineoff edge_heartbeat edge_stress edge_apb edge_disable edge_timers edge_storm \
              edge_bothbad edge_inflight
SESSION_TESTS := session_skew
POOL_TESTS := pool_pressure pool_race pool_samecycle
RECOVERY_TESTS := recovery_under_fill recovery_order disable_past_fifo
CUT_TESTS := cut_frame_bytes
FAULT_TESTS := quota_zero quota_one fill_past_n hole_overtaken
LINE_TESTS := line_cut_header line_cut_area line_cut_area_buffered line_pair_move \
              line_disable_decided
REVIEW2_TESTS := report_session keep_past_fifo disable_deferred_top disable_busy_wait short_enable \
                 cut_trimmed
REFUSE_TESTS := refuse_twice refuse_pairs refuse_disable refuse_session refuse_one_line \
                refuse_gap_stall refuse_session_copy
DISABLE_TESTS := disable_report
HOLES_TESTS := unkept_rounds unkept_long_frame unkept_session_passed unkept_disable_passed
LARGE_TESTS += large_unkept_rounds
EPOCH_TESTS := disable_old_epoch disable_old_epoch_low loss_old_epoch
LARGE_TESTS += large_disable_old_epoch
# the constrained-random mix runs in CI at seeds 1 to 5, each as a test of its own, and at the
# seeds after them that found a fault listed in known_failures.txt
RANDOM_SEEDS := 1 2 3 4 5 6 22 24 30 40 42 46 50 63 67 68 76 80 102 119 148 150 161 171 175 189 261 392 420 467
RANDOM_TESTS := $(addprefix random_s,$(RANDOM_SEEDS))
COVER_TESTS += cover_report cover_retry cover_losstail
# the proof build (2 lines, 2 feeds, 8 pages, 8-bit sequence) runs the tests written for its sizes
PROOF_TESTS := proof_dr2 proof_wrap proof_switch proof_quota_zero proof_hole_overtaken \
               proof_refuse_twice proof_disable_report proof_unkept_rounds
SMALL_TESTS += $(REVIEW_TESTS) $(BUFFER_TESTS) $(RULE_TESTS) $(DRAIN_TESTS) $(HAZARD_TESTS) \
               $(COVER_TESTS) $(EDGE_TESTS) $(SURVIVOR_TESTS)
SMALL_TESTS += $(SESSION_TESTS)
SMALL_TESTS += $(POOL_TESTS)
SMALL_TESTS += $(RECOVERY_TESTS)
SMALL_TESTS += $(CUT_TESTS)
SMALL_TESTS += $(FAULT_TESTS)
SMALL_TESTS += $(LINE_TESTS)
SMALL_TESTS += $(REVIEW2_TESTS)
SMALL_TESTS += $(REFUSE_TESTS)
SMALL_TESTS += $(DISABLE_TESTS)
SMALL_TESTS += $(HOLES_TESTS)
SMALL_TESTS += $(EPOCH_TESTS)
SMALL_TESTS += $(RANDOM_TESTS)
SMALL_TESTS += review_hc1 review_hc2 review_hc5
PROOF_TESTS += proof_review_hc3 proof_review_hc4 proof_disable_old_epoch
BEAT_TESTS := beat_first_skew beat_started_skew beat_request
SMALL_TESTS += $(BEAT_TESTS)
LARGE_TESTS += large_beat_first_skew large_beat_started_skew
PROOF_TESTS += proof_beat_first_skew proof_beat_started_skew
REVIEWHB_TESTS := review_hb1 review_hb2 review_hb3 review_hb4
SMALL_TESTS += $(REVIEWHB_TESTS)

TB_FILES := $(ROOT)/dv/model/jfh_model_pkg.sv $(ROOT)/dv/tb/jfh_tb_if.sv \
            $(ROOT)/dv/tb/jfh_tb_pkg.sv $(ROOT)/dv/tb/jfh_top_chk.sv $(ROOT)/dv/tb/jfh_tb_top.sv
TB_DEPS := $(TB_FILES) $(wildcard $(ROOT)/dv/tb/*.svh) $(wildcard $(RTL_ROOT)/rtl/*.sv) \
           $(wildcard $(RTL_ROOT)/rtl/*.f)
EXTRA := $(wildcard $(RTL_ROOT)/dv/models/*.sv) $(wildcard $(RTL_ROOT)/dv/sva/*.sv)
TB_DEPS += $(EXTRA)

# mutant copies build at CXX_OPT=-O0, which compiles several times faster
CXX_OPT ?= -O2
# the large build generates about 60 MB of C++, so it is compiled at -O1 to keep its build time down
VERILATOR_FLAGS := --binary --timing --assert -O2 -j $(JOBS) --top-module jfh_tb_top \
                   --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
                   -I$(ROOT)/dv/tb -CFLAGS $(CXX_OPT) --build-jobs $(JOBS) -Wno-TIMESCALEMOD
# with COVERAGE=1 the small build counts line and user coverage of rtl/ and every test writes its
# own database. Toggle coverage is left out of CI because it halves the simulation speed.
COVERAGE ?= 0
# COVERAGE_TOGGLE=1 adds toggle coverage of rtl/ to the coverage build (make coverage-toggle)
COVERAGE_TOGGLE ?= 0
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt -CFLAGS -O0
COV_RUN = +verilator+coverage+file+$(TB_BUILD)/cov/$(1).dat
# the coverage build has its own folder, so a plain build is never taken for it
SMALL := small_cov
ifeq ($(COVERAGE_TOGGLE),1)
COV_FLAGS += --coverage-toggle
SMALL := small_cov_toggle
endif
else
SMALL := small
endif
run_flags = +verilator+rand+reset+2 +verilator+seed+$(1) +verilator+error+limit+1000 \
            +seed=$(1) +cases=$(ROOT)/dv/tests/cases
RUN_FLAGS := $(call run_flags,$(SEED))
# random_s<n> runs at seed n
test_seed = $(if $(filter random_s%,$(1)),$(patsubst random_s%,%,$(1)),$(SEED))

.PHONY: all test test-small gen build clean pcap-check random-seeds \
        $(addprefix run-,$(SMALL_TESTS) $(LARGE_TESTS) $(PROOF_TESTS))

all: test

gen:
	python3 $(ROOT)/dv/scripts/jfh_gen.py $(ROOT)/dv/tests/cases

$(TB_BUILD)/$(SMALL)/Vjfh_tb_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/$(SMALL)
	cd $(RTL_ROOT) && verilator $(VERILATOR_FLAGS) $(COV_FLAGS) -f rtl/jfh_small.f $(EXTRA) $(TB_FILES) \
	  --Mdir $(TB_BUILD)/$(SMALL) > $(TB_BUILD)/$(SMALL)/build.log 2>&1 || \
	  (tail -40 $(TB_BUILD)/$(SMALL)/build.log; false)

$(TB_BUILD)/large/Vjfh_tb_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/large
	cd $(RTL_ROOT) && verilator $(VERILATOR_FLAGS) -CFLAGS -O1 -f rtl/jfh_large.f $(EXTRA) $(TB_FILES) \
	  --Mdir $(TB_BUILD)/large > $(TB_BUILD)/large/build.log 2>&1 || (tail -40 $(TB_BUILD)/large/build.log; false)

$(TB_BUILD)/proof/Vjfh_tb_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/proof
	cd $(RTL_ROOT) && verilator $(VERILATOR_FLAGS) -f rtl/jfh_proof.f $(EXTRA) $(TB_FILES) \
	  --Mdir $(TB_BUILD)/proof > $(TB_BUILD)/proof/build.log 2>&1 || (tail -40 $(TB_BUILD)/proof/build.log; false)

build: $(TB_BUILD)/$(SMALL)/Vjfh_tb_top $(TB_BUILD)/large/Vjfh_tb_top $(TB_BUILD)/proof/Vjfh_tb_top

# a test passes when it says so, no assertion fired and its capture passes tshark
define run_test
run-$(1): $(TB_BUILD)/$(2)/Vjfh_tb_top
	mkdir -p $(TB_BUILD)/logs $(TB_BUILD)/cov
	-cd $(TB_BUILD)/logs && timeout 900 $(TB_BUILD)/$(2)/Vjfh_tb_top $(call run_flags,$(call test_seed,$(1))) \
	  $(COV_RUN) +test=$(1) \
	  +capture=$(TB_BUILD)/logs > $(1).log 2>&1
	-python3 $(ROOT)/dv/scripts/jfh_pcap_check.py $(TB_BUILD)/logs/$(1).pcap >> $(TB_BUILD)/logs/$(1).log 2>&1
	@if grep -q "^TEST $(1) PASSED" $(TB_BUILD)/logs/$(1).log && \
	    ! grep -q -e "%Error" -e "^ERROR" -e "CAPTURE FAILED" $(TB_BUILD)/logs/$(1).log; then \
	  echo "PASS $(1)"; echo "$(1)" >> $(TB_BUILD)/logs/passed; \
	else \
	  echo "FAIL $(1)"; echo "$(1)" >> $(TB_BUILD)/logs/failed; \
	  grep -m 12 -e "%Error" -e "^ERROR" -e "CAPTURE FAILED" -e "^TEST" $(TB_BUILD)/logs/$(1).log; \
	fi
endef

$(foreach t,$(SMALL_TESTS),$(eval $(call run_test,$(t),$(SMALL))))
$(foreach t,$(LARGE_TESTS),$(eval $(call run_test,$(t),large)))
$(foreach t,$(PROOF_TESTS),$(eval $(call run_test,$(t),proof)))

# the small build only, for toggle coverage outside CI
test-small:
	rm -rf $(TB_BUILD)/logs/passed $(TB_BUILD)/logs/failed $(TB_BUILD)/cov
	$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target $(addprefix run-,$(SMALL_TESTS))
	@passed=$$(cat $(TB_BUILD)/logs/passed 2>/dev/null | wc -l); \
	failed=$$(cat $(TB_BUILD)/logs/failed 2>/dev/null | wc -l); \
	echo "$$passed passed, $$failed failed"

test:
	rm -rf $(TB_BUILD)/logs/passed $(TB_BUILD)/logs/failed $(TB_BUILD)/cov
	$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target $(addprefix run-,$(SMALL_TESTS) $(LARGE_TESTS) $(PROOF_TESTS))
	@passed=$$(cat $(TB_BUILD)/logs/passed 2>/dev/null | wc -l); \
	failed=$$(cat $(TB_BUILD)/logs/failed 2>/dev/null | wc -l); \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

# the random mix at seeds 1 to SEEDS, outside CI, with a summary of the failing seeds
SEEDS ?= 200
RANDOM_JOBS ?= 3
# extra plusargs for triage, for example +random_quiet_output
RANDOM_ARGS ?=
RANDOM_OUT ?= $(TB_BUILD)/random

random-seeds: $(TB_BUILD)/$(SMALL)/Vjfh_tb_top
	rm -rf $(RANDOM_OUT)
	mkdir -p $(RANDOM_OUT)
	seq 1 $(SEEDS) | xargs -P $(RANDOM_JOBS) -I{} sh -c 'cd $(RANDOM_OUT) && \
	  timeout 900 $(TB_BUILD)/$(SMALL)/Vjfh_tb_top $(call run_flags,{}) $(RANDOM_ARGS) +test=random_s{} \
	    +capture=$(RANDOM_OUT) > s{}.log 2>&1; \
	  python3 $(ROOT)/dv/scripts/jfh_pcap_check.py random_s{}.pcap >> s{}.log 2>&1; \
	  if grep -q "^TEST random_s{} PASSED" s{}.log && \
	     ! grep -q -e "%Error" -e "^ERROR" -e "CAPTURE FAILED" s{}.log; then \
	    echo "PASS random_s{}"; else echo "FAIL random_s{}"; fi' | tee $(RANDOM_OUT)/verdicts
	@passed=$$(grep -c "^PASS" $(RANDOM_OUT)/verdicts); \
	failed=$$(grep -c "^FAIL" $(RANDOM_OUT)/verdicts); \
	{ echo "seeds run: $(SEEDS)"; echo "passed: $$passed"; echo "failed: $$failed"; \
	  echo "failing seeds: $$(grep "^FAIL" $(RANDOM_OUT)/verdicts | sed 's/FAIL random_s//' | \
	    sort -n | tr '\n' ' ')"; } | tee $(RANDOM_OUT)/summary.txt

clean:
	rm -rf $(TB_BUILD)
