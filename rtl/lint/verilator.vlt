`verilator_config
// The package serves every build and the software header, so each build leaves some constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ubf_pkg.sv"
