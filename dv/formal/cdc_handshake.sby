# amp_cdc_handshake: full proof (abc pdr) with two free clocks (multiclock), REQ_W = RSP_W = 2
# (harness amp_fv_cdc_handshake.sv).
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top amp_fv_cdc_handshake amp_cdc_sync.sv amp_cdc_handshake.sv amp_fv_cdc_handshake.sv
prep -top amp_fv_cdc_handshake

[files]
../../rtl/common/amp_cdc_sync.sv
../../rtl/common/amp_cdc_handshake.sv
amp_fv_cdc_handshake.sv
