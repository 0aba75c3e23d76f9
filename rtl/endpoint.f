rtl/pkg/acg_pkg.sv
rtl/ore/acg_ore_pkg.sv
rtl/rob/acg_rob_pkg.sv
rtl/ibc/acg_ibc_pkg.sv
rtl/common/acg_fifo.sv
rtl/common/acg_skid.sv
rtl/common/acg_rr_arb.sv
rtl/common/acg_ram_sp.sv
rtl/common/acg_ram_1r1w.sv
rtl/common/acg_flop_1r1w.sv
rtl/ore/acg_ore.sv
rtl/ore/acg_ore_front.sv
rtl/ore/acg_ore_wbuf.sv
rtl/ore/acg_ore_limit.sv
rtl/rob/acg_rob.sv
rtl/rob/acg_rob_bank.sv
rtl/rob/acg_rob_bdrain.sv
rtl/rob/acg_rob_free_list.sv
rtl/rob/acg_rob_intake.sv
rtl/rob/acg_rob_list.sv
rtl/rob/acg_rob_rdrain.sv
rtl/rob/acg_rob_ready_queue.sv
rtl/rob/acg_rob_tags.sv
rtl/txp/acg_txp.sv
rtl/txp/acg_txp_credit.sv
rtl/txp/acg_txp_store.sv
rtl/rxu/acg_rxu.sv
rtl/dll/acg_dll.sv
rtl/dll/acg_dll_crc_rem.sv
rtl/dll/acg_dll_crc_fold.sv
rtl/dll/acg_dll_crc.sv
rtl/dll/acg_dll_init.sv
rtl/dll/acg_dll_replay.sv
rtl/dll/acg_dll_rx.sv
rtl/dll/acg_dll_tx_frame.sv
rtl/dll/acg_dll_tx_crc.sv
rtl/dll/acg_dll_tx_out.sv
rtl/dll/acg_dll_tx.sv
rtl/ibc/acg_ibc_aw.sv
rtl/ibc/acg_ibc.sv
rtl/ibc/acg_ibc_alu.sv
rtl/ibc/acg_ibc_atomic.sv
rtl/ibc/acg_ibc_feeder.sv
rtl/ibc/acg_ibc_fifo2.sv
rtl/ibc/acg_ibc_freelist.sv
rtl/ibc/acg_ibc_hazard.sv
rtl/ibc/acg_ibc_hold.sv
rtl/ibc/acg_ibc_route.sv
rtl/ibc/acg_ibc_accept.sv
rtl/ibc/acg_ibc_intake.sv
rtl/ibc/acg_ibc_rbuf.sv
rtl/ibc/acg_ibc_rsp_select.sv
rtl/ibc/acg_ibc_rsp_wlist.sv
rtl/ibc/acg_ibc_rsp_data.sv
rtl/ibc/acg_ibc_rsp.sv
rtl/ibc/acg_ibc_sched.sv
rtl/ibc/acg_ibc_wbuf.sv
rtl/lpm/acg_lpm_predict.sv
rtl/lpm/acg_lpm.sv
rtl/csr/acg_csr_log.sv
rtl/csr/acg_csr_count.sv
rtl/csr/acg_csr.sv
rtl/top/acg_core.sv
rtl/top/acg_link_endpoint.sv
