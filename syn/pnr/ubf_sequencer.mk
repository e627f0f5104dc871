# No half-adder cells in this unit. Hold repair after clock-tree synthesis
# buffers the descriptor RAM's inputs, and it stopped with ODB-1200 when it
# met the SN output of a HAxp5 cell, which the platform's views disagree on
# (the fast-corner library names that arc differently, STA-1111).
export ADDER_MAP_FILE =
