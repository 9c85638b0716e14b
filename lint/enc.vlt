`verilator_config
// The encoder takes checksum beats in segment order; the tag is checked by the bound checker
// (dv/sva/enc), not by the logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc.sv" -match "*'cks_tag'*"
// The stream always runs to its end and the write DMA drops bytes past the capacity, so the
// capacity-reached flag is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc.sv" -match "*'dat_full'*"
// The tag queue's push ready and pop valid are implied by room_o and the one status per stream;
// the bound checker observes them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'q_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_sts.sv" -match "*'q_valid'*"
// The encoder uses the tag, fmt, level, first_seg, last_seg, dst_addr and dst_cap fields of the
// segment command; the other fields serve the feeder and the match lane.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/amp_enc_ctrl.sv" -match "*'seg_cmd_i'*"
