`verilator_config

// the package holds the whole shared vocabulary; not every constant is used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acg_pkg.sv"

// the RAM wrappers have no reset; their simulation-only range checks start after the first
// clock edge, which needs an initialized flag
lint_off -rule PROCASSINIT -file "*rtl/common/acg_ram_*.sv"
lint_off -rule PROCASSINIT -file "*rtl/common/acg_flop_1r1w.sv"

// the completer top leaves the core's subordinate outputs open, because that variant has no
// subordinate port and the core drives those outputs to constants
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/acg_link_completer.sv"
