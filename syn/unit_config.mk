# OpenROAD flow configuration that synthesizes one unit of the large build on its own. UNIT selects the module.
UNIT ?= ubf_lane
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

UBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(UBF_ROOT)/syn/recipe.mk

export VERILOG_FILES = $(addprefix $(UBF_ROOT)/,$(shell grep -v '^\s*$$' $(UBF_ROOT)/rtl/ubf.f))
export SDC_FILE = $(UBF_ROOT)/syn/unit_constraint.sdc

# RAM macros, one per line
UBF_MACROS = fakeregfile_128x64
UBF_MACROS += fakeregfile_32x46
UBF_MACROS += fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
