[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL acg_ram_1r1w.sv acg_rob_free_list.sv acg_fv_rob_free_list.sv --top acg_fv_rob_free_list
prep -top acg_fv_rob_free_list

[files]
../../rtl/common/acg_ram_1r1w.sv
../../rtl/rob/acg_rob_free_list.sv
acg_fv_rob_free_list.sv
