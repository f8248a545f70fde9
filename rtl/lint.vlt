`verilator_config
// The package holds the whole format set; not every build uses every constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/wk_pkg.sv"
// The interfaces name their stop handshake abort; the clash is only with a C++ library name
lint_off -rule SYMRSVDWORD -file "*rtl/if/*.sv"
