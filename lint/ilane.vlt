`verilator_config
// The decoder pushes commands only while the registered FIFO level shows room, so the FIFO's
// combinational push ready is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane.sv" -match "*'cmd_push_ready'*"
// One checksum context: the result's lane index is always 0, and the byte count equals the
// output stage's own count of the bytes written.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_out.sv" -match "*'res_lane'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_out.sv" -match "*'res_isize'*"
// Fields the lane does not need: the queue and the descriptor fields other than source,
// destination, capacity, format and flags (the queue manager uses them); the write status's
// byte count and overflow flag and dat_full (the lane counts its bytes and never gives more
// than the capacity, so it knows both itself).
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane.sv" -match "*'unused_*"
// With 16-byte read beats every beat is one chunk and the half index stays zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_inbuf.sv" -match "*'half_q'*"
// The checker decodes the whole copy command but checks only its length and distance; the bit
// offset field is the copy engine's to report.
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/ilane/amp_ilane_chk.sv" -match "*'cf'*"
// The output stage gets only beats without the context flag (save beats go to amp_ilane_ctx).
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_out.sv" -match "*'beat_i'*"
// The restored record carries every field of the decoder state; the framing parser and the
// dynamic header decoder each take their own fields from it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_frame.sv" -match "*'rs_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ilane/amp_ilane_dhdr.sv" -match "*'rs_i'*"
