rtl/pkg/acg_pkg.sv
rtl/ibc/acg_ibc_pkg.sv
rtl/common/acg_fifo.sv
rtl/common/acg_skid.sv
rtl/common/acg_rr_arb.sv
rtl/common/acg_ram_sp.sv
rtl/common/acg_ram_1r1w.sv
rtl/ibc/acg_ibc_freelist.sv
rtl/ibc/acg_ibc_fifo2.sv
rtl/ibc/acg_ibc_wbuf.sv
rtl/ibc/acg_ibc_route.sv
rtl/ibc/acg_ibc_accept.sv
rtl/ibc/acg_ibc_intake.sv
rtl/ibc/acg_ibc_hazard.sv
rtl/ibc/acg_ibc_hold.sv
rtl/ibc/acg_ibc_sched.sv
rtl/ibc/acg_ibc_feeder.sv
rtl/ibc/acg_ibc_alu.sv
rtl/ibc/acg_ibc_atomic.sv
rtl/ibc/acg_ibc_rbuf.sv
rtl/ibc/acg_ibc_rsp_select.sv
rtl/ibc/acg_ibc_rsp_wlist.sv
rtl/ibc/acg_ibc_rsp_data.sv
rtl/ibc/acg_ibc_rsp.sv
rtl/ibc/acg_ibc_aw.sv
rtl/ibc/acg_ibc.sv
dv/unit/ibc/tb_ibc.sv
