`verilator_config

// the package holds the whole shared vocabulary; not every constant is used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acg_pkg.sv"
