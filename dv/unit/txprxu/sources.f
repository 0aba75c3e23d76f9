rtl/pkg/acg_pkg.sv
rtl/common/acg_flop_1r1w.sv
rtl/txp/acg_txp_store.sv
rtl/txp/acg_txp_credit.sv
rtl/txp/acg_txp.sv
rtl/rxu/acg_rxu.sv
dv/unit/txprxu/tb_txprxu.sv
