rtl/pkg/acg_pkg.sv
rtl/lpm/acg_lpm_predict.sv
rtl/lpm/acg_lpm.sv
dv/unit/lpm/tb_lpm_pkg.sv
dv/unit/lpm/tb_lpm_pcs.sv
dv/unit/lpm/tb_lpm_link.sv
dv/unit/lpm/tb_lpm_peer.sv
dv/unit/lpm/tb_lpm.sv
