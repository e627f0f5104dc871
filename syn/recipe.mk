# Synthesis recipe shared by the whole-design and the unit configurations. The Synthesis
# document gives the reason for every setting.
export PLATFORM = asap7
export VERILOG_DEFINES = -D UBF_ASAP7_MACROS

export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS = -noabc

# Brent-Kung carry chains (the Yosys default) instead of the flow's Kogge-Stone map
export SYNTH_OPERATIONS_ARGS = -noabc

# Full and half adders of the carry-save trees map onto the platform's adder cells
export ADDER_MAP_FILE = $(PLATFORM_DIR)/yoSys/cells_adders_$(PRIMARY_VT_TAG).v

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Clock crossings of the APB bridge, sourced by the constraint files
export UBF_APB_CROSSING_TCL = $(UBF_ROOT)/syn/apb_crossing.tcl

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
