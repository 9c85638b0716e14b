`verilator_config
// The token buffer uses only the huff field of the segment command; the other fields serve the
// feeder, match lane and encoder.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf.sv" -match "*'seg_cmd'*"
// The match selector never sets eob on its tokens; the token buffer decides block ends itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf.sv" -match "*'in_eob'*"
// The drain queue always has room by the read credit; its push ready is observed by the checker
// (dv/sva/tokbuf).
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_pp.sv" -match "*'dq_push_ready'*"
// The histogram request queues are never pushed while full (at most one closed block without
// hist_done per half); their push ready and level are left to the checker (dv/sva/tokbuf).
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_hist.sv" -match "*'rq_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_hist.sv" -match "*'rq_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_hist.sv" -match "*'pd_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_hist.sv" -match "*'pd_level'*"
// Histogram reads are whole rows of 8 counters (hist_rd_idx is a multiple of 8 by the interface
// contract), so the index's three low bits are not used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tokbuf/amp_tokbuf_hist.sv" -match "*'unused_idx_lo'*"
