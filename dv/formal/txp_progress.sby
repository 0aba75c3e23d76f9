[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_ram_1r1w.sv acg_flop_1r1w.sv acg_fv_txp_credit_open.sv acg_txp_store.sv acg_txp.sv acg_fv_txp_progress.sv --top acg_fv_txp_progress
prep -top acg_fv_txp_progress

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/common/acg_ram_1r1w.sv
../../rtl/common/acg_flop_1r1w.sv
acg_fv_txp_credit_open.sv
../../rtl/txp/acg_txp_store.sv
../../rtl/txp/acg_txp.sv
acg_fv_txp_progress.sv
