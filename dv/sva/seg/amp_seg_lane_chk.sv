// amp_seg_lane_chk: checker bound to every amp_seg_lane. One segment per lane: start only while
// idle; each segment command, the placement command, the feeder start, enc_cks and enc_done
// taken once per segment, all of them before the result; enc_done carries the lane's tag; the
// placement command names the segment's destination and capacity. Every valid held with stable
// payload until ready.
module amp_seg_lane_chk
  import amp_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  // Start
  input logic                         idle_o,
  input logic                         start_i,
  // Segment commands
  input logic                         mlane_valid,
  input logic                         mlane_ready,
  input seg_cmd_t                     mlane_cmd,
  input logic                         tokbuf_valid,
  input logic                         tokbuf_ready,
  input seg_cmd_t                     tokbuf_cmd,
  input logic                         enc_valid,
  input logic                         enc_ready,
  input seg_cmd_t                     enc_cmd,
  // Placement command
  input logic                         pc_valid_o,
  input logic                         pc_ready_i,
  input logic        [           1:0] pc_seg_o,
  input logic        [AXI_ADDR_W-1:0] pc_dst_o,
  input logic        [     LEN_W-1:0] pc_cap_o,
  // Feeder start
  input logic                         feed_valid_o,
  input logic                         feed_ready_i,
  // Checksums and encoder done
  input logic                         cks_valid,
  input logic                         cks_ready,
  input logic        [     TAG_W-1:0] cks_tag,
  input logic        [          31:0] cks_crc32,
  input logic        [          31:0] cks_adler32,
  input logic        [          31:0] cks_isize,
  input logic                         done_valid,
  input logic                         done_ready,
  input logic        [     TAG_W-1:0] done_tag,
  // Result
  input logic                         res_valid_o,
  input logic                         res_ready_i,
  input logic        [     TAG_W-1:0] res_tag_o,
  input job_result_t                  res_result_o
);
  logic mlane_taken_q;
  logic tokbuf_taken_q;
  logic enc_taken_q;
  logic feed_taken_q;
  logic cks_taken_q;
  logic done_taken_q;
  logic pc_taken_q;
  logic pc_fire;
  logic mlane_fire;
  logic tokbuf_fire;
  logic enc_fire;
  logic feed_fire;
  logic cks_fire;
  logic done_fire;

  assign mlane_fire  = mlane_valid & mlane_ready;
  assign tokbuf_fire = tokbuf_valid & tokbuf_ready;
  assign enc_fire    = enc_valid & enc_ready;
  assign feed_fire   = feed_valid_o & feed_ready_i;
  assign cks_fire    = cks_valid & cks_ready;
  assign done_fire   = done_valid & done_ready;
  assign pc_fire     = pc_valid_o & pc_ready_i;

  // Handshakes seen in the current job; cleared at the start of the next.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      mlane_taken_q  <= 1'b0;
      tokbuf_taken_q <= 1'b0;
      enc_taken_q    <= 1'b0;
      feed_taken_q   <= 1'b0;
      cks_taken_q    <= 1'b0;
      done_taken_q   <= 1'b0;
      pc_taken_q     <= 1'b0;
    end else begin
      mlane_taken_q  <= mlane_taken_q | mlane_fire;
      tokbuf_taken_q <= tokbuf_taken_q | tokbuf_fire;
      enc_taken_q    <= enc_taken_q | enc_fire;
      feed_taken_q   <= feed_taken_q | feed_fire;
      cks_taken_q    <= cks_taken_q | cks_fire;
      done_taken_q   <= done_taken_q | done_fire;
      pc_taken_q     <= pc_taken_q | pc_fire;
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);

  a_once_mlane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mlane_fire |-> !mlane_taken_q);

  a_once_tokbuf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tokbuf_fire |-> !tokbuf_taken_q);

  a_once_enc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_fire |-> !enc_taken_q);

  a_once_feed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) feed_fire |-> !feed_taken_q);

  a_once_cks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cks_fire |-> !cks_taken_q);

  a_once_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_fire |-> !done_taken_q);

  a_once_pc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pc_fire |-> !pc_taken_q);

  a_pc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pc_valid_o && !pc_ready_i |=> pc_valid_o && $stable(
      pc_seg_o
  ) && $stable(
      pc_dst_o
  ) && $stable(
      pc_cap_o
  ));

  a_pc_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pc_valid_o && enc_taken_q |-> pc_dst_o == enc_cmd.dst_addr[AXI_ADDR_W-1:0] &&
    pc_cap_o == enc_cmd.dst_cap);

  a_done_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_fire |-> done_tag == enc_cmd.tag);

  a_result_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o |-> mlane_taken_q && tokbuf_taken_q && enc_taken_q && feed_taken_q
    && cks_taken_q && done_taken_q && pc_taken_q);

  a_mlane_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mlane_valid && !mlane_ready |=> mlane_valid && $stable(
      mlane_cmd
  ));

  a_tokbuf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tokbuf_valid && !tokbuf_ready |=> tokbuf_valid && $stable(
      tokbuf_cmd
  ));

  a_enc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_valid && !enc_ready |=> enc_valid && $stable(
      enc_cmd
  ));

  a_cks_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cks_valid && !cks_ready |=> cks_valid && $stable(
      cks_tag
  ) && $stable(
      cks_crc32
  ) && $stable(
      cks_adler32
  ) && $stable(
      cks_isize
  ));

  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_tag_o
  ) && $stable(
      res_result_o
  ));
endmodule : amp_seg_lane_chk
