-f rtl/completer.f
rtl/ore/acg_ore_pkg.sv
rtl/rob/acg_rob_pkg.sv
rtl/ore/acg_ore.sv
rtl/ore/acg_ore_front.sv
rtl/ore/acg_ore_wbuf.sv
rtl/ore/acg_ore_limit.sv
rtl/rob/acg_rob.sv
rtl/rob/acg_rob_bank.sv
rtl/rob/acg_rob_bdrain.sv
rtl/rob/acg_rob_free_list.sv
rtl/rob/acg_rob_intake.sv
rtl/rob/acg_rob_list.sv
rtl/rob/acg_rob_rdrain.sv
rtl/rob/acg_rob_ready_queue.sv
rtl/rob/acg_rob_tags.sv
rtl/top/acg_link_endpoint.sv
+incdir+.
+define+ACG_TB_COMPLETER_B
dv/top/acg_tb_pkg.sv
dv/top/acg_tb_axi_mgr.sv
dv/top/acg_tb_axi_mem.sv
dv/top/acg_tb_apb.sv
dv/top/acg_tb_pcs.sv
dv/top/acg_tb_channel.sv
dv/top/acg_tb_flit_mon.sv
dv/top/acg_tb_power_probe.sv
dv/top/tb_top.sv
dv/top_completer/tb_top_completer.sv
dv/common/acg_crc_dpi.c
dv/common/acg_args_dpi.c
