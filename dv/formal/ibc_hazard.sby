[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_ibc_pkg.sv acg_ibc_hazard.sv acg_fv_ibc_hazard.sv --top acg_fv_ibc_hazard
prep -top acg_fv_ibc_hazard

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/ibc/acg_ibc_pkg.sv
../../rtl/ibc/acg_ibc_hazard.sv
acg_fv_ibc_hazard.sv
