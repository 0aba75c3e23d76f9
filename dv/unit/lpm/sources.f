rtl/pkg/acg_pkg.sv
rtl/lpm/acg_lpm.sv
dv/unit/lpm/tb_lpm.sv
