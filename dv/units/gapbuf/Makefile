ROOT := $(abspath ../../..)
BUILD ?= build
# a relative build folder is taken from the repository root, as make test runs from there
OUT ?= $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/units/gapbuf
JOBS ?= $(shell nproc)
SEEDS ?= 1 2 3
# proof-build seeds 12 and 24 found a page released twice and a trim across the 8-bit wrap
PROOF_SEEDS ?= $(SEEDS) 12 24
TESTS := basic ports dr1 dr2 dr4 dr8 dr12 dr13 trim quota floor all_pages close_loss close_epoch \
  close_disable hole_report reset rsv_cycle stream_tags skip_head reload_head
PROOF_TESTS := basic dr1 dr2 dr4 trim close_loss close_epoch reset
TB := $(CURDIR)/jfh_gapbuf_tb_pkg.sv $(CURDIR)/jfh_gapbuf_tb.sv
DV := $(wildcard $(ROOT)/dv/models/*.sv $(ROOT)/dv/sva/*.sv)
DV_UNIT := $(wildcard $(ROOT)/dv/models/*.sv $(ROOT)/dv/sva/jfh_gapbuf*.sv)
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  --x-assign unique -O2 --top-module jfh_gapbuf_tb -I$(CURDIR)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
# toggle coverage is taken from the top-level testbench alone (make coverage-toggle)
VFLAGS += --coverage-line --coverage-user $(ROOT)/dv/coverage.vlt -CFLAGS -O1
RUN_FLAGS += +verilator+coverage+file+$(OUT)/cov/$$name.dat
endif

.PHONY: test build seeds clean

build: $(OUT)/small/Vjfh_gapbuf_tb $(OUT)/proof/Vjfh_gapbuf_tb

# the whole file list first; when another unit does not parse, the unit alone with its wrappers
$(OUT)/%/Vjfh_gapbuf_tb: $(TB) jfh_gapbuf_tests.svh $(wildcard $(ROOT)/rtl/*.sv) $(DV)
	mkdir -p $(OUT)
	rm -f $@
	cd $(ROOT) && verilator $(VFLAGS) -j $(JOBS) -Mdir $(OUT)/$* -f rtl/jfh_$*.f $(DV) $(TB) \
	  >$(OUT)/$*.build.log 2>&1 || { \
	  echo "whole list of the $* build failed, building the unit alone"; \
	  grep -m3 Error $(OUT)/$*.build.log; \
	  grep -E 'define|jfh_(pkg|reg_pkg|fifo|ram_1p|ram_1r1w|reset_sync|gapbuf[a-z_]*)\.sv' rtl/jfh_$*.f \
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
	  if [ -x $(OUT)/$$build/Vjfh_gapbuf_tb ]; then \
	    $(OUT)/$$build/Vjfh_gapbuf_tb $(RUN_FLAGS) +TEST=$$test +SEED=$$seed +NAME=$$name \
	      >$$log 2>&1; \
	  else echo "build $$build failed" >$$log; fi; \
	  grep -E '^(ERROR|measure)|Assertion failed' $$log | head -12; \
	  if grep -qx "PASS $$name" $$log; then echo "PASS $$name"; pass=$$((pass + 1)); \
	  else echo "FAIL $$name"; fail=$$((fail + 1)); fi; }; \
	for t in $(TESTS); do run small $$t 1 gapbuf_$$t; done; \
	for s in $(SEEDS); do run small random $$s gapbuf_random_s$$s; done; \
	for t in $(PROOF_TESTS); do run proof $$t 1 gapbuf_proof_$$t; done; \
	for s in $(PROOF_SEEDS); do run proof random $$s gapbuf_proof_random_s$$s; done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# the random tests at seeds 1 to UNIT_SEEDS, outside CI
seeds: build
	@../seeds.sh $(OUT) Vjfh_gapbuf_tb gapbuf small:random proof:random

clean:
	rm -rf $(OUT)
