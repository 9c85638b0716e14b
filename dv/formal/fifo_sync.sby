# amp_fifo_sync: full proof (abc pdr) with DEPTH 3, WIDTH 2 (harness amp_fv_fifo_sync.sv).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top amp_fv_fifo_sync amp_fifo_sync.sv amp_fv_fifo_sync.sv
prep -top amp_fv_fifo_sync

[files]
../../rtl/common/amp_fifo_sync.sv
amp_fv_fifo_sync.sv
