amp_pkg.sv
amp_seg_if.sv
amp_tok_if.sv
amp_htb_if.sv
amp_halt_if.sv
amp_dbgrd_if.sv
amp_fifo_sync.sv
amp_skid_buffer.sv
amp_ram_1r1w.sv
amp_ram_1p.sv
amp_tokbuf_pkg.sv
amp_tokbuf_sym.sv
amp_tokbuf_hist.sv
amp_tokbuf_taper.sv
amp_tokbuf_cut.sv
amp_tokbuf_pp.sv
amp_tokbuf.sv
amp_fv_tokbuf_credit.sv
