[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_fv_dll_crc.sv acg_dll_rx.sv acg_fv_dll_rx.sv --top acg_fv_dll_rx
prep -top acg_fv_dll_rx

[files]
../../rtl/pkg/acg_pkg.sv
acg_fv_dll_crc.sv
../../rtl/dll/acg_dll_rx.sv
acg_fv_dll_rx.sv
