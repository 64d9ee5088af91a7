`verilator_config
// The package holds the whole specification's constants; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/oc_pkg.sv"
// Macro simulation models mirror the PDK port lists, which include unused clock splits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/macros/*.sv"
// Checkers take whole request structs and look at a few fields of each.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*.sv"
// pready is the synchronized reset itself, so it is low for exactly the cycles the block is in reset.
lint_off -rule SYNCASYNCNET -file "*rtl/top/oc_sm.sv"
