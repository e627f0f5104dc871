# Reads one build of the whole design and fails on a latch, a combinational loop,
# an undriven or a multiply driven net. Arguments: build name, then the RTL files.
set build [lindex $argv 0]
set files [lrange $argv 1 end]

yosys read_slang -D SYNTHESIS {*}$files rtl/top/ubf_top_${build}.sv --top ubf_top_${build}
yosys hierarchy -check -top ubf_top_${build}
yosys proc
yosys flatten
yosys opt_clean

# No latch may be inferred
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys check -assert
