[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_txp_credit.sv acg_fv_txp_credit.sv --top acg_fv_txp_credit
prep -top acg_fv_txp_credit

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/txp/acg_txp_credit.sv
acg_fv_txp_credit.sv
