dv/sva/tokbuf/amp_tokbuf_chk.sv
dv/sva/tokbuf/amp_tokbuf_htb_chk.sv
dv/sva/tokbuf/amp_tokbuf_bind.sv
dv/sva/tokbuf/amp_tokbuf_htb_bind.sv
dv/sva/tokbuf/amp_tokbuf_credit_chk.sv
dv/sva/tokbuf/amp_tokbuf_credit_bind.sv
