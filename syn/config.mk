# OpenROAD flow configuration for Unau-BF on ASAP7. SYNTH_BUILD selects large, small or proof.
SYNTH_BUILD ?= large
export DESIGN_NAME = ubf_top_$(SYNTH_BUILD)
export DESIGN_NICKNAME = ubf_$(SYNTH_BUILD)

UBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(UBF_ROOT)/syn/recipe.mk

export VERILOG_FILES = $(addprefix $(UBF_ROOT)/,$(shell grep -v '^\s*$$' $(UBF_ROOT)/rtl/ubf.f)) \
	$(UBF_ROOT)/rtl/top/ubf_top_$(SYNTH_BUILD).sv
export SDC_FILE = $(UBF_ROOT)/syn/constraint.sdc

# The lanes are one module, synthesized once and instantiated in every lane
export UBF_SHARED_MODULES = ubf_lane
export SYNTH_CANONICALIZE_TCL = $(UBF_ROOT)/syn/share_modules.tcl
export SYNTH_KEEP_MODULES = ubf_lane

# RAM macros, one per line
UBF_MACROS = fakeregfile_128x64
UBF_MACROS += fakeregfile_32x46
UBF_MACROS += fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
