# Table credit, encoder side (amp_enc_tbl): full proof (k-induction, smtbmc yices), N_TOK 4
# (harness amp_fv_enc_credit.sv).
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top amp_fv_enc_credit -F enc_credit.f
prep -top amp_fv_enc_credit

[files]
enc_credit.f
../../rtl/pkg/amp_pkg.sv
../../rtl/pkg/amp_htb_if.sv
../../rtl/pkg/amp_dbgrd_if.sv
../../rtl/common/amp_fifo_sync.sv
../../rtl/common/amp_ram_1r1w.sv
../../rtl/enc/amp_enc_tbl.sv
amp_fv_enc_credit.sv
