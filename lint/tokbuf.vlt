`verilator_config
// The token buffer uses only the huff field of the segment command; the other fields serve the
// feeder, match lane and encoder.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf.sv" -match "*'seg_cmd'*"
// The match selector never sets eob on its tokens; the token buffer decides block ends itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf.sv" -match "*'in_eob'*"
// The drain queue always has room by the read credit; its push ready is observed by the checker
// (dv/sva/tokbuf).
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_pp.sv" -match "*'dq_push_ready'*"
