# OpenROAD flow configuration for Unau-BF on ASAP7. SYNTH_BUILD selects large, small or proof.
SYNTH_BUILD ?= large
export PLATFORM = asap7
export DESIGN_NAME = ubf_top_$(SYNTH_BUILD)
export DESIGN_NICKNAME = ubf_$(SYNTH_BUILD)

UBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(UBF_ROOT)/,$(shell grep -v '^\s*$$' $(UBF_ROOT)/rtl/ubf.f)) \
	$(UBF_ROOT)/rtl/top/ubf_top_$(SYNTH_BUILD).sv
export VERILOG_DEFINES = -D UBF_ASAP7_MACROS
export SDC_FILE = $(UBF_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
