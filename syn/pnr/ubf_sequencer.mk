# No half-adder cells in this unit. Hold repair after clock-tree synthesis
# buffers the descriptor RAM's inputs, and it stopped with ODB-1200 when it
# met the SN output of a HAxp5 cell, which the platform's views disagree on
# (the fast-corner library names that arc differently, STA-1111).
export ADDER_MAP_FILE =

# Floorplan
# The four descriptor RAM macros stand in two columns at the left and right
# die edges, with their pin edges facing the core (syn/pnr/ubf_sequencer_macros.tcl).
# With the shared floorplan they stood in a row along the bottom edge, two
# pairs facing each other across 4 um, and global routing overflowed where the
# nets of the block pins behind that row crossed it. The block pins therefore
# keep off the die edge behind each column. The unit has 2,455 port bits, and
# the 193 um square die of the shared floorplan leaves about 4,370 pin slots on
# the rest of its edge (one pin every 0.096 um). The detailed router's memory
# grows with the die area, and on the 260 um die that the earlier 5,939 port
# bits needed it was stopped by the out-of-memory killer at 18.8 GB.
UBF_DIE_SIDE = 193
UBF_MACRO_HEIGHT = 84
export UBF_MACRO_COLUMN_GAP = 4
export UBF_MACRO_COLUMN_LOW := $(shell awk 'BEGIN { print ($(UBF_DIE_SIDE) - 2 * $(UBF_MACRO_HEIGHT) - $(UBF_MACRO_COLUMN_GAP)) / 2 }')
UBF_PIN_EXCLUDE_LOW := $(shell awk 'BEGIN { print $(UBF_MACRO_COLUMN_LOW) - 2 }')
UBF_PIN_EXCLUDE_HIGH := $(shell awk 'BEGIN { print $(UBF_DIE_SIDE) - $(UBF_MACRO_COLUMN_LOW) + 2 }')

export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(UBF_DIE_SIDE) $(UBF_DIE_SIDE)
export CORE_AREA = 1 1 $(shell expr $(UBF_DIE_SIDE) - 1) $(shell expr $(UBF_DIE_SIDE) - 1)
export MACRO_PLACEMENT_TCL = $(UBF_ROOT)/syn/pnr/ubf_sequencer_macros.tcl
export PLACE_PINS_ARGS = -exclude left:$(UBF_PIN_EXCLUDE_LOW)-$(UBF_PIN_EXCLUDE_HIGH) \
	-exclude right:$(UBF_PIN_EXCLUDE_LOW)-$(UBF_PIN_EXCLUDE_HIGH)

# Cell rows start 5 um from the macros instead of 2, which leaves the pin
# edge of each macro (522 signal pins at 0.144 um) room to fan out.
export MACRO_ROWS_HALO_X = 5
