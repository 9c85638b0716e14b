// amp_common_bind: binds the common-cell checkers to every instance of each cell, by module
// name. Bind directives only, at compilation-unit scope; compile this file after the cells and
// the checkers.
bind amp_fifo_sync amp_fifo_sync_chk #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_sync_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .push_valid_i(push_valid_i),
  .push_ready_o(push_ready_o),
  .push_data_i (push_data_i),
  .pop_valid_o (pop_valid_o),
  .pop_ready_i (pop_ready_i),
  .pop_data_o  (pop_data_o),
  .level_o     (level_o)
);

bind amp_skid_buffer amp_skid_buffer_chk #(
  .WIDTH(WIDTH)
) u_skid_buffer_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o)
);

bind amp_rr_arb amp_rr_arb_chk #(
  .N(N)
) u_rr_arb_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_i      (req_i),
  .advance_i  (advance_i),
  .gnt_o      (gnt_o),
  .gnt_idx_o  (gnt_idx_o),
  .gnt_valid_o(gnt_valid_o)
);

bind amp_cdc_handshake amp_cdc_handshake_chk #(
  .REQ_W(REQ_W),
  .RSP_W(RSP_W)
) u_cdc_handshake_chk (
  .src_clk_i         (src_clk_i),
  .src_rst_ni        (src_rst_ni),
  .src_busy_q        (src_busy_q),
  .src_req_valid_i   (src_req_valid_i),
  .src_req_ready_o   (src_req_ready_o),
  .src_req_data_i    (src_req_data_i),
  .src_rsp_valid_o   (src_rsp_valid_o),
  .src_rsp_data_o    (src_rsp_data_o),
  .dst_clk_i         (dst_clk_i),
  .dst_rst_ni        (dst_rst_ni),
  .dst_pending_q     (dst_pending_q),
  .dst_req_tgl_sync  (dst_req_tgl_sync),
  .dst_req_tgl_seen_q(dst_req_tgl_seen_q),
  .dst_req_valid_o   (dst_req_valid_o),
  .dst_req_data_o    (dst_req_data_o),
  .dst_rsp_valid_i   (dst_rsp_valid_i),
  .dst_rsp_data_i    (dst_rsp_data_i)
);

bind amp_ram_1p amp_ram_1p_chk #(
  .DEPTH(DEPTH)
) u_ram_1p_chk (
  .clk_i     (clk_i),
  .req_i     (req_i),
  .addr_i    (addr_i),
  .dbg_req_i (dbg_req_i),
  .dbg_addr_i(dbg_addr_i)
);

bind amp_ram_1r1w amp_ram_1r1w_chk #(
  .DEPTH(DEPTH)
) u_ram_1r1w_chk (
  .clk_i     (clk_i),
  .we_i      (we_i),
  .waddr_i   (waddr_i),
  .re_i      (re_i),
  .raddr_i   (raddr_i),
  .dbg_req_i (dbg_req_i),
  .dbg_addr_i(dbg_addr_i)
);
