# Table credit, token buffer side (amp_tokbuf): full proof (k-induction, smtbmc yices), N_TOK 4,
# DEPTH 256, inputs free (harness amp_fv_tokbuf_credit.sv).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top amp_fv_tokbuf_credit -F tokbuf_credit.f
prep -top amp_fv_tokbuf_credit

[files]
tokbuf_credit.f
../../rtl/pkg/amp_pkg.sv
../../rtl/pkg/amp_seg_if.sv
../../rtl/pkg/amp_tok_if.sv
../../rtl/pkg/amp_htb_if.sv
../../rtl/pkg/amp_halt_if.sv
../../rtl/pkg/amp_dbgrd_if.sv
../../rtl/common/amp_fifo_sync.sv
../../rtl/common/amp_skid_buffer.sv
../../rtl/common/amp_ram_1r1w.sv
../../rtl/common/amp_ram_1p.sv
../../rtl/tokbuf/amp_tokbuf_pkg.sv
../../rtl/tokbuf/amp_tokbuf_sym.sv
../../rtl/tokbuf/amp_tokbuf_hist.sv
../../rtl/tokbuf/amp_tokbuf_taper.sv
../../rtl/tokbuf/amp_tokbuf_cut.sv
../../rtl/tokbuf/amp_tokbuf_pp.sv
../../rtl/tokbuf/amp_tokbuf.sv
amp_fv_tokbuf_credit.sv
