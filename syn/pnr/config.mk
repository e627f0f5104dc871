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

# Hold repair after clock-tree synthesis and after global routing aims 30 ps
# above zero. Both repairs time the wires from global routing, and the wires of
# the detailed router are longer: the output writer's FIFO closed hold at
# +0.03 ps after global routing and ended at -15.7 ps at BC after detailed
# routing, on the read address into a RAM macro.
export HOLD_SLACK_MARGIN = 30

# The router's stock arguments, plus -no_pin_access. Global routing has already
# computed pin access and stored the access points in the database, and the
# router would otherwise compute them again (10 minutes for 9,000 cells).
export DETAILED_ROUTE_ARGS = -droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -no_pin_access

# Per-unit overrides
-include $(UBF_ROOT)/syn/pnr/$(UNIT).mk
