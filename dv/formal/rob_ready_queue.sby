[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL acg_rob_ready_queue.sv acg_fv_rob_ready_queue.sv --top acg_fv_rob_ready_queue
prep -top acg_fv_rob_ready_queue

[files]
../../rtl/rob/acg_rob_ready_queue.sv
acg_fv_rob_ready_queue.sv
