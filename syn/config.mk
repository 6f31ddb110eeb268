export JFH_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= jfh_top
export DESIGN_NICKNAME ?= jfh_top

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export BUILD_SIZE ?= large
JFH_FILE_LIST = $(JFH_ROOT)/rtl/jfh_$(BUILD_SIZE).f
export VERILOG_FILES = $(addprefix $(JFH_ROOT)/,$(shell grep '^rtl/' $(JFH_FILE_LIST)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(shell grep '^+define+' $(JFH_FILE_LIST)))
export SDC_FILE = $(JFH_ROOT)/pnr/constraint.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# the flow's keep-size estimate has no cost for a black box, so such a run is flattened
ifeq ($(strip $(SYNTH_BLACKBOXES)),)
export SYNTH_HIERARCHICAL = 1
else
export SYNTH_HIERARCHICAL = 0
endif
