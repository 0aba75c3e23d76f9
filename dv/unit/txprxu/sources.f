rtl/pkg/acg_pkg.sv
rtl/txp/acg_txp_queue.sv
rtl/txp/acg_txp_credit.sv
rtl/txp/acg_txp.sv
rtl/rxu/acg_rxu.sv
dv/unit/txprxu/tb_txprxu.sv
