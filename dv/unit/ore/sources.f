rtl/pkg/acg_pkg.sv
rtl/common/acg_skid.sv
rtl/common/acg_fifo.sv
rtl/common/acg_rr_arb.sv
rtl/ore/acg_ore_pkg.sv
rtl/ore/acg_ore_front.sv
rtl/ore/acg_ore_wbuf.sv
rtl/ore/acg_ore_limit.sv
rtl/ore/acg_ore.sv
dv/unit/ore/tb_ore.sv
