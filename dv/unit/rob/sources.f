rtl/pkg/acg_pkg.sv
rtl/rob/acg_rob_pkg.sv
rtl/common/acg_fifo.sv
rtl/common/acg_ram_1r1w.sv
rtl/common/acg_ram_sp.sv
rtl/rob/acg_rob_free_list.sv
rtl/rob/acg_rob_ready_queue.sv
rtl/rob/acg_rob_list.sv
rtl/rob/acg_rob_tags.sv
rtl/rob/acg_rob_bank.sv
rtl/rob/acg_rob_intake.sv
rtl/rob/acg_rob_rdrain.sv
rtl/rob/acg_rob_bdrain.sv
rtl/rob/acg_rob.sv
dv/unit/rob/tb_rob.sv
