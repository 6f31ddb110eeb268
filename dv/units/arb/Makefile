ROOT := $(abspath ../../..)
BUILD ?= build
# a relative build folder is taken from the repository root, as make test runs from there
OUT ?= $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/units/arb
JOBS ?= $(shell nproc)
SEEDS ?= 1 2 3
# seeds that once failed: 10 decides a copy inside the hole of a tail frame as that frame ends
# bad, 131 aborts the first frame after enable, 154 defers a copy against a speculative N, and
# 169 decides a copy in order while an aborted append waits for its retire
RECOVERY_SEEDS ?= $(SEEDS) 10 131 154 169
TESTS := in_order straddle replay fill overflow heartbeat session enable loss dr3 tail_rule \
  fill_owner line_buffer overflow_count reset abort_1514 abort_96 abort_512 abort_stalled \
  abort_cut_stalled
TESTS += skew_latency tail_hole_fill loss_fill loss_epoch third_epoch disable_old_epoch session_order
TESTS += pick_order end_race fill_two_holes response_under_fill
TESTS += disable_after_word7 disable_deferred
TESTS += fill_past_expected quota_reveal stale_report
TESTS += refused_wait record_stall refused_session
TESTS += refused_copies disable_refused session_refused loss_stale_tag
TESTS += refused_two_holes refused_under_fill
TESTS += beat_word7
PROOF_TESTS := in_order straddle dr3 fill heartbeat reset
TB := $(CURDIR)/jfh_arb_tb_pkg.sv $(CURDIR)/jfh_arb_tb.sv
DV := $(wildcard $(ROOT)/dv/models/*.sv $(ROOT)/dv/sva/*.sv)
DV_UNIT := $(wildcard $(ROOT)/dv/models/*.sv $(ROOT)/dv/sva/jfh_arb*.sv)
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  --x-assign unique -O2 --top-module jfh_arb_tb -I$(CURDIR)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
# the coverage model has one generated file of several MB that takes over half an hour at -O1
# toggle coverage is taken from the top-level testbench alone (make coverage-toggle)
VFLAGS += --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt -CFLAGS -O0
RUN_FLAGS += +verilator+coverage+file+$(OUT)/cov/$$name.dat
endif

.PHONY: test build seeds clean

build: $(OUT)/small/Vjfh_arb_tb $(OUT)/proof/Vjfh_arb_tb

# the whole file list first; when another unit does not parse, the unit alone with its wrappers
$(OUT)/%/Vjfh_arb_tb: $(TB) jfh_arb_tests.svh $(wildcard $(ROOT)/rtl/*.sv) $(DV)
	mkdir -p $(OUT)
	rm -f $@
	cd $(ROOT) && verilator $(VFLAGS) -j $(JOBS) -Mdir $(OUT)/$* -f rtl/jfh_$*.f $(DV) $(TB) \
	  >$(OUT)/$*.build.log 2>&1 || { \
	  echo "whole list of the $* build failed, building the unit alone"; \
	  grep -m3 Error $(OUT)/$*.build.log; \
	  grep -E 'define|jfh_(pkg|reg_pkg|fifo|ram_1p|ram_1r1w|reset_sync|arb[a-z_]*)\.sv' rtl/jfh_$*.f \
	    >$(OUT)/$*.unit.f; \
	  verilator $(VFLAGS) -j $(JOBS) -Mdir $(OUT)/$* -f $(OUT)/$*.unit.f $(DV_UNIT) $(TB) \
	    >$(OUT)/$*.unit.build.log 2>&1 || { tail -30 $(OUT)/$*.unit.build.log; exit 1; }; }

$(OUT):
	mkdir -p $(OUT)

test: | $(OUT)
	@rm -rf $(OUT)/cov && mkdir -p $(OUT)/cov
	@$(MAKE) --no-print-directory build || true
	@pass=0; fail=0; \
	run() { build=$$1; test=$$2; seed=$$3; name=$$4; \
	  log=$(OUT)/$$name.log; \
	  if [ -x $(OUT)/$$build/Vjfh_arb_tb ]; then \
	    $(OUT)/$$build/Vjfh_arb_tb $(RUN_FLAGS) +TEST=$$test +SEED=$$seed +NAME=$$name \
	      >$$log 2>&1; \
	  else echo "build $$build failed" >$$log; fi; \
	  grep -E '^ERROR|Assertion failed' $$log | head -8; \
	  if grep -qx "PASS $$name" $$log; then echo "PASS $$name"; pass=$$((pass + 1)); \
	  else echo "FAIL $$name"; fail=$$((fail + 1)); fi; }; \
	for t in $(TESTS); do run small $$t 1 arb_$$t; done; \
	for s in $(SEEDS); do run small random $$s arb_random_s$$s; done; \
	for s in $(RECOVERY_SEEDS); do run small random_recovery $$s arb_random_recovery_s$$s; done; \
	for t in $(PROOF_TESTS); do run proof $$t 1 arb_proof_$$t; done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# the random tests at seeds 1 to UNIT_SEEDS, outside CI
seeds: $(OUT)/small/Vjfh_arb_tb
	@../seeds.sh $(OUT) Vjfh_arb_tb arb small:random small:random_recovery

clean:
	rm -rf $(OUT)
