[tasks]
flops
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -D SYNTHESIS -D FORMAL -G STORE=0 acg_ibc_fifo2.sv acg_ram_1r1w.sv acg_ibc_freelist.sv acg_fv_ibc_freelist.sv --top acg_fv_ibc_freelist
ram: read_slang -D SYNTHESIS -D FORMAL -G STORE=1 acg_ibc_fifo2.sv acg_ram_1r1w.sv acg_ibc_freelist.sv acg_fv_ibc_freelist.sv --top acg_fv_ibc_freelist
prep -top acg_fv_ibc_freelist

[files]
../../rtl/ibc/acg_ibc_fifo2.sv
../../rtl/common/acg_ram_1r1w.sv
../../rtl/ibc/acg_ibc_freelist.sv
acg_fv_ibc_freelist.sv
