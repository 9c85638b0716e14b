rtl/tokbuf/amp_tokbuf_pkg.sv
rtl/tokbuf/amp_tokbuf_sym.sv
rtl/tokbuf/amp_tokbuf_hist.sv
rtl/tokbuf/amp_tokbuf_taper.sv
rtl/tokbuf/amp_tokbuf_cut.sv
rtl/tokbuf/amp_tokbuf_pp.sv
rtl/tokbuf/amp_tokbuf.sv
