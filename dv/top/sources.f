-f rtl/endpoint.f
+incdir+.
dv/top/acg_tb_pkg.sv
dv/top/acg_tb_axi_mgr.sv
dv/top/acg_tb_axi_mem.sv
dv/top/acg_tb_apb.sv
dv/top/acg_tb_pcs.sv
dv/top/acg_tb_channel.sv
dv/top/acg_tb_flit_mon.sv
dv/top/acg_tb_power_probe.sv
dv/top/tb_top.sv
dv/common/acg_crc_dpi.c
dv/common/acg_args_dpi.c
