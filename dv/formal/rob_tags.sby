[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_rob_pkg.sv acg_ram_1r1w.sv acg_rob_tags.sv acg_fv_rob_tags.sv --top acg_fv_rob_tags
prep -top acg_fv_rob_tags
flatten
cutpoint w:u_dut.now_r

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/rob/acg_rob_pkg.sv
../../rtl/common/acg_ram_1r1w.sv
../../rtl/rob/acg_rob_tags.sv
acg_fv_rob_tags.sv
