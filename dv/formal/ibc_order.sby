[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_ibc_pkg.sv acg_rr_arb.sv acg_ram_1r1w.sv acg_ibc_hazard.sv acg_ibc_sched.sv acg_fv_ibc_order.sv --top acg_fv_ibc_order
prep -top acg_fv_ibc_order

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/ibc/acg_ibc_pkg.sv
../../rtl/common/acg_rr_arb.sv
../../rtl/common/acg_ram_1r1w.sv
../../rtl/ibc/acg_ibc_hazard.sv
../../rtl/ibc/acg_ibc_sched.sv
acg_fv_ibc_order.sv
