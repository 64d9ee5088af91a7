`verilator_config
// The package holds the whole specification's constants; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/oc_pkg.sv"
// Macro simulation models mirror the PDK port lists, which include unused clock splits.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/macros/*.sv"
