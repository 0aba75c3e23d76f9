+incdir+dv/common
rtl/pkg/acg_pkg.sv
rtl/common/acg_fifo.sv
rtl/common/acg_ram_sp.sv
rtl/dll/acg_dll_crc_rem.sv
rtl/dll/acg_dll_crc_fold.sv
rtl/dll/acg_dll_crc.sv
rtl/dll/acg_dll_init.sv
rtl/dll/acg_dll_rx.sv
rtl/dll/acg_dll_replay.sv
rtl/dll/acg_dll_tx_frame.sv
rtl/dll/acg_dll_tx_crc.sv
rtl/dll/acg_dll_tx_out.sv
rtl/dll/acg_dll_tx.sv
rtl/dll/acg_dll.sv
rtl/lpm/acg_lpm_predict.sv
rtl/lpm/acg_lpm.sv
dv/unit/dll/tb_dll.sv
dv/common/acg_crc_dpi.c
