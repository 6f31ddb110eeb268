export JFH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# units are laid out at the small build unless their configuration names another
JFH_BUILD ?= small
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
JFH_FILE_LIST = $(JFH_ROOT)/rtl/jfh_$(JFH_BUILD).f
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

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20
