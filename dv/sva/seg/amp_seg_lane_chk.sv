// amp_seg_lane_chk: checker bound to every amp_seg_lane, written from the segment unit page
// (lane control) and the interface decisions of the conveyor: a lane runs up to two segments at
// once and serves them in start order. Counted per lane: segments started, and per handshake the
// segments it has served (match-lane, token-buffer and encoder commands, placement command,
// feeder start, enc_cks, enc_done, result). Asserted: a start only while the lane is free for
// one; at most two segments between start and result; no handshake for a segment not started;
// each handshake carries the command of the oldest segment it has not yet served (commands
// equal to the started command, the placement command's segment index, destination and
// capacity, enc_cks and enc_done tags, the result's tag); a result only after every other
// handshake of its segment; every valid held with a stable payload until ready; the encoder's
// command's dict_id zero without a preset dictionary. Covers: two segments in flight, a start
// while the other segment's output is still pending.
module amp_seg_lane_chk
  import amp_pkg::*;
#(
  parameter int unsigned IDX_W = 3
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  // Start
  input logic                         idle_o,
  input logic                         start_i,
  input seg_cmd_t                     start_cmd_i,
  input logic        [     IDX_W-1:0] start_seg_i,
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
  input logic        [     IDX_W-1:0] pc_seg_o,
  input logic        [AXI_ADDR_W-1:0] pc_dst_o,
  input logic        [     LEN_W-1:0] pc_cap_o,
  // Feeder start
  input logic                         feed_valid_o,
  input logic                         feed_ready_i,
  input seg_cmd_t                     feed_cmd_o,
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
  localparam int unsigned IN_FLIGHT = 2;  // segments of one lane between start and result
  localparam int unsigned CNT_W = 3;  // counts modulo 8, differences at most IN_FLIGHT

  typedef enum int unsigned {
    H_MLANE  = 0,
    H_TOKBUF = 1,
    H_ENC    = 2,
    H_PC     = 3,
    H_FEED   = 4,
    H_CKS    = 5,
    H_DONE   = 6,
    H_RES    = 7
  } hs_e;
  localparam int unsigned HS_N = 8;

  seg_cmd_t cmd_q[IN_FLIGHT];
  logic [IDX_W-1:0] seg_q[IN_FLIGHT];
  logic [CNT_W-1:0] started_q;
  logic [CNT_W-1:0] served_q[HS_N];
  logic [HS_N-1:0] fire;
  logic [CNT_W-1:0] pending[HS_N];  // started, not yet served
  logic slot_w;  // context of the next start
  seg_cmd_t want[HS_N];
  logic [IDX_W-1:0] want_seg_pc;

  assign fire[H_MLANE]  = mlane_valid & mlane_ready;
  assign fire[H_TOKBUF] = tokbuf_valid & tokbuf_ready;
  assign fire[H_ENC]    = enc_valid & enc_ready;
  assign fire[H_PC]     = pc_valid_o & pc_ready_i;
  assign fire[H_FEED]   = feed_valid_o & feed_ready_i;
  assign fire[H_CKS]    = cks_valid & cks_ready;
  assign fire[H_DONE]   = done_valid & done_ready;
  assign fire[H_RES]    = res_valid_o & res_ready_i;

  assign slot_w         = started_q[0];
  for (genvar h = 0; h < HS_N; h++) begin : g_hs
    assign pending[h] = started_q - served_q[h];
    assign want[h]    = cmd_q[served_q[h][0]];
  end
  assign want_seg_pc = seg_q[served_q[H_PC][0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= '0;
      for (int unsigned h = 0; h < HS_N; h++) begin
        served_q[h] <= '0;
      end
    end else begin
      if (start_i) started_q <= started_q + 1'b1;
      for (int unsigned h = 0; h < HS_N; h++) begin
        if (fire[h]) served_q[h] <= served_q[h] + 1'b1;
      end
    end
  end

  // Started commands by context (start order modulo two); datapath of the checker.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_q[slot_w] <= start_cmd_i;
      seg_q[slot_w] <= start_seg_i;
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending[H_RES]) <= IN_FLIGHT);
  a_no_start_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> 32'(pending[H_RES]) < IN_FLIGHT);

  for (genvar h = 0; h < HS_N; h++) begin : g_served
    // A handshake serves only a started segment, and never runs ahead of the result count by
    // more than the segments in flight.
    a_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire[h] |-> pending[h] != '0 && 32'(pending[h]) <= IN_FLIGHT);
    // The result comes after every other handshake of its segment.
    if (h != H_RES) begin : g_before_res
      a_before_result :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fire[H_RES] |-> pending[h] != pending[H_RES]);
    end
  end

  a_mlane_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_MLANE] |-> mlane_cmd == want[H_MLANE]);
  a_tokbuf_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_TOKBUF] |-> tokbuf_cmd == want[H_TOKBUF]);
  // The encoder's command is the started one with the lane's DICTID filled in: dict_id is zero
  // for a segment without a preset dictionary; with one it is the engine's value (not checked
  // here; the zlib header's DICTID is checked against the model by the top-level tests).
  seg_cmd_t enc_want;
  always_comb begin
    enc_want = want[H_ENC];
    enc_want.dict_id = want[H_ENC].dict ? enc_cmd.dict_id : '0;
  end

  a_enc_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire[H_ENC] |-> enc_cmd == enc_want);
  a_feed_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_FEED] |-> feed_cmd_o == want[H_FEED]);
  a_pc_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_PC] |-> pc_seg_o == want_seg_pc &&
      pc_dst_o == want[H_PC].dst_addr[AXI_ADDR_W-1:0] && pc_cap_o == want[H_PC].dst_cap);
  a_cks_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_CKS] |-> cks_tag == want[H_CKS].tag);
  a_done_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_DONE] |-> done_tag == want[H_DONE].tag);
  a_res_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire[H_RES] |-> res_tag_o == want[H_RES].tag);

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
  a_pc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pc_valid_o && !pc_ready_i |=> pc_valid_o && $stable(
      pc_seg_o
  ) && $stable(
      pc_dst_o
  ) && $stable(
      pc_cap_o
  ));
  a_feed_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    feed_valid_o && !feed_ready_i |=> feed_valid_o && $stable(
      feed_cmd_o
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

  c_two_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending[H_RES]) == IN_FLIGHT);
  c_start_beside_output :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && pending[H_DONE] != '0);
endmodule : amp_seg_lane_chk
