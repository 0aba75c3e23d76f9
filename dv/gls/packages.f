rtl/pkg/acg_pkg.sv
rtl/ore/acg_ore_pkg.sv
rtl/rob/acg_rob_pkg.sv
rtl/ibc/acg_ibc_pkg.sv
