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

.PHONY: test header

test: header

header:
	@for build in $(BUILDS); do ./check_header.sh $$build $(OUT)/header_$$build; done
