`verilator_config

// the package holds the whole shared vocabulary; not every constant is used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acg_pkg.sv"

// the RAM wrappers have no reset; their simulation-only range checks start after the first
// clock edge, which needs an initialized flag
lint_off -rule PROCASSINIT -file "*rtl/common/acg_ram_*.sv"
