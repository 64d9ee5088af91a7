`verilator_config
// The package holds the whole specification's constants; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/oc_pkg.sv"
// Macro simulation models mirror the PDK port lists, which include unused clock splits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/macros/*.sv"
// Checkers take whole request structs and look at a few fields of each.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*.sv"
// Bound checkers sample the synchronized reset at the clock to check that every port is quiet in reset.
lint_off -rule SYNCASYNCNET -file "*rtl/common/oc_reset_sync.sv"
