`verilator_config
// The package serves every build and the software header, so each build leaves some constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ubf_pkg.sv"
// The size functions take the whole configuration struct and read one or two of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ubf_pkg.sv" -match "*function variable*'cfg'*"
