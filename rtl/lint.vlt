`verilator_config
// The package holds the whole format set; not every build uses every constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/wk_pkg.sv"
