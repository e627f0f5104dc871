# OpenROAD flow configuration that places and routes one unit. UNIT selects the module.
UNIT ?= ubf_axi_master
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

UBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(UBF_ROOT)/syn/recipe.mk

export VERILOG_FILES = $(addprefix $(UBF_ROOT)/,$(shell grep -v '^\s*$$' $(UBF_ROOT)/rtl/ubf.f)) \
	$(wildcard $(UBF_ROOT)/syn/pnr/$(UNIT).sv)
export SDC_FILE = $(UBF_ROOT)/syn/pnr/constraint.sdc

# RAM macros, one per line
UBF_MACROS = fakeregfile_128x64
UBF_MACROS += fakeregfile_32x46
UBF_MACROS += fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UBF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Per-unit overrides
-include $(UBF_ROOT)/syn/pnr/$(UNIT).mk
