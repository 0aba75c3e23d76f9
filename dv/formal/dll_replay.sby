[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_pkg.sv acg_ram_sp.sv acg_dll_replay.sv acg_fv_dll_replay.sv --top acg_fv_dll_replay
prep -top acg_fv_dll_replay

[files]
../../rtl/pkg/acg_pkg.sv
../../rtl/common/acg_ram_sp.sv
../../rtl/dll/acg_dll_replay.sv
acg_fv_dll_replay.sv
