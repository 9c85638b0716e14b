dv/sva/tokbuf/amp_tokbuf_chk.sv
dv/sva/tokbuf/amp_tokbuf_bind.sv
