[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_rob_pkg.sv acg_ram_1r1w.sv acg_rob_ready_queue.sv acg_rob_list.sv acg_fv_rob_list.sv --top acg_fv_rob_list
prep -top acg_fv_rob_list

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/rob/acg_rob_pkg.sv
../../rtl/common/acg_ram_1r1w.sv
../../rtl/rob/acg_rob_ready_queue.sv
../../rtl/rob/acg_rob_list.sv
acg_fv_rob_list.sv
