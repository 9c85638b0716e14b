`verilator_config
// The encoder takes checksum beats in segment order; the tag is checked by the bound checker
// (dv/sva/enc), not by the logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc.sv" -match "*'cks_tag'*"
// The tag queue's push ready and pop valid are implied by room_o and the one status per stream;
// the bound checker observes them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'q_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'q_valid'*"
// The encoder uses the tag, fmt, level, first_seg, last_seg, dst_addr and dst_cap fields of the
// segment command; the other fields serve the feeder and the match lane.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_ctrl.sv" -match "*'seg_cmd_i'*"
// The flag queue is pushed once per closed stream and at most two streams are closed without
// their status, so it is never pushed while full; its push ready and level serve the checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'f_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'f_level'*"
// The block type queue is filled under its push ready and emptied by the sequencer; its level
// serves the checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_tbl.sv" -match "*'bt_level'*"
