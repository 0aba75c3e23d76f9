[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_ibc_pkg.sv acg_skid.sv acg_ibc_aw.sv acg_fv_ibc_aw.sv --top acg_fv_ibc_aw
prep -top acg_fv_ibc_aw

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/ibc/acg_ibc_pkg.sv
../../rtl/common/acg_skid.sv
../../rtl/ibc/acg_ibc_aw.sv
acg_fv_ibc_aw.sv
