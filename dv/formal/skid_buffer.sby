# amp_skid_buffer: full proof (abc pdr), WIDTH 2 (harness amp_fv_skid_buffer.sv).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top amp_fv_skid_buffer amp_skid_buffer.sv amp_fv_skid_buffer.sv
prep -top amp_fv_skid_buffer

[files]
../../rtl/common/amp_skid_buffer.sv
amp_fv_skid_buffer.sv
