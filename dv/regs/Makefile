ROOT := $(abspath ../..)
BUILD_DIR := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(or $(BUILD),build))
OUT ?= $(BUILD_DIR)/csr
BUILDS := large small proof
RTL_LIST = $(ROOT)/rtl/jfh_$(1).f
CSR_FILES := $(addprefix $(ROOT)/,rtl/jfh_pkg.sv rtl/jfh_reg_pkg.sv rtl/jfh_csr_pkg.sv \
	rtl/jfh_csr_counter.sv rtl/jfh_csr_line.sv rtl/jfh_csr_feed.sv rtl/jfh_csr.sv \
	dv/sva/jfh_csr_counter_chk.sv dv/sva/jfh_csr_chk.sv)
VERILATOR_FLAGS := --binary -j 4 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique

.PHONY: test header csr

test: header csr

header:
	@for build in $(BUILDS); do ./check_header.sh $$build $(OUT)/header_$$build; done

csr:
	@for build in $(BUILDS); do \
	  define=$$(head -1 $(call RTL_LIST,$$build) | grep '^+define' || true); \
	  dir=$(OUT)/csr_$$build; \
	  if ! verilator $(VERILATOR_FLAGS) $$define -Mdir $$dir --top-module jfh_csr_tb -o sim \
	      $(CSR_FILES) jfh_csr_tb.sv >$$dir.log 2>&1; then \
	    tail -20 $$dir.log; echo "FAIL csr_$$build (build)"; continue; \
	  fi; \
	  $$dir/sim +verilator+rand+reset+2 +verilator+seed+7 >$$dir.run.log 2>&1; \
	  grep -E '^(error|%Error)' $$dir.run.log | head -20; \
	  grep -E '^(PASS|FAIL) ' $$dir.run.log || echo "FAIL csr_$$build (no verdict)"; \
	done
