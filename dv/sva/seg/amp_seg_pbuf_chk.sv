// amp_seg_pbuf_chk: checker bound to amp_seg_pbuf, written from the segment unit page ("Prime
// forwarding", ordering and checker): an allocation takes a free entry and decides one open row
// with the open's key; every RAM write of an entry is to an allocated entry, at the count of
// words written since its allocation (in order, each word once), not past the entry; every RAM
// read is of an allocated entry whose reader has not ended, at a word already written; a
// reader lane is granted only reads of the entry allocated to it; an entry is freed only after
// its writer's and its reader's end. Shadow state here, not the design's. Covers: an entry read
// while its writer still writes, all entries held at once.
module amp_seg_pbuf_chk
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned JOB_SLOTS  = 8,
  parameter  int unsigned ENT_N      = 4,
  parameter  int unsigned WORDS      = 256,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned ENT_W      = (ENT_N > 1) ? $clog2(ENT_N) : 1,
  localparam int unsigned WADDR_W    = $clog2(WORDS),
  localparam int unsigned WCNT_W     = $clog2(WORDS + 1)
) (
  input logic                                                clk_i,
  input logic                                                rst_ni,
  input logic [NUM_CLANES-1:0][          1:0]                row_open_i,
  input logic [NUM_CLANES-1:0][          1:0][   SLOT_W-1:0] row_slot_i,
  input logic [NUM_CLANES-1:0][          1:0][SEG_IDX_W-1:0] row_seg_i,
  input logic [NUM_CLANES-1:0][          1:0]                row_fwd_o,
  input logic [     ENT_W-1:0]                               row_ent_o,
  input logic [NUM_CLANES-1:0]                               open_req_i,
  input logic [NUM_CLANES-1:0][   SLOT_W-1:0]                open_slot_i,
  input logic [NUM_CLANES-1:0][SEG_IDX_W-1:0]                open_seg_i,
  input logic [NUM_CLANES-1:0]                               open_ack_o,
  input logic                                                open_hit_o,
  input logic [NUM_CLANES-1:0]                               wr_end_i,
  input logic [NUM_CLANES-1:0]                               rd_gnt_o,
  input logic [NUM_CLANES-1:0][    ENT_W-1:0]                rd_ent_i,
  input logic [NUM_CLANES-1:0]                               rd_end_i,
  input logic [NUM_CLANES-1:0][    ENT_W-1:0]                rd_end_ent_i,
  input logic [     ENT_N-1:0]                               busy_q,
  input logic [     ENT_N-1:0]                               we_q,
  input logic [     ENT_N-1:0][   WCNT_W-1:0]                wcnt_q,
  input logic [     ENT_N-1:0]                               ent_rd,
  input logic [     ENT_N-1:0][  WADDR_W-1:0]                ent_raddr
);
  localparam int unsigned LANE_W = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1;

  logic [ENT_N-1:0] sh_busy_q;
  logic [ENT_N-1:0][WCNT_W-1:0] sh_wcnt_q;
  logic [ENT_N-1:0] sh_wend_q;
  logic [ENT_N-1:0] sh_rend_q;
  logic [ENT_N-1:0][LANE_W-1:0] sh_wlane_q;
  logic [ENT_N-1:0][LANE_W-1:0] sh_rlane_q;
  // Free by the shadow's own record: never allocated, or both ends seen and no write in flight.
  // The design clears busy_q in the cycle after that and may allocate the entry in the same
  // cycle, while sh_busy_q (which follows busy_q) still reads 1.
  logic [ENT_N-1:0] sh_free;
  logic [LANE_W-1:0] open_lane;
  logic [LANE_W-1:0] row_lane;
  logic [2*NUM_CLANES-1:0] fwd_flat;
  logic [2*NUM_CLANES-1:0] open_flat;
  logic key_ok;

  always_comb begin
    open_lane = '0;
    row_lane  = '0;
    key_ok    = 1'b1;
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      if (open_ack_o[l]) begin
        open_lane = LANE_W'(l);
      end
      for (int unsigned c = 0; c < 2; c++) begin
        fwd_flat[2*l+c]  = row_fwd_o[l][c];
        open_flat[2*l+c] = row_open_i[l][c];
        if (row_fwd_o[l][c]) begin
          row_lane = LANE_W'(l);
        end
      end
    end
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (row_fwd_o[l][c] && (row_slot_i[l][c] != open_slot_i[open_lane] ||
                                row_seg_i[l][c] != open_seg_i[open_lane])) begin
          key_ok = 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < ENT_N; e++) begin : g_free
    assign sh_free[e] = !sh_busy_q[e] || (sh_wend_q[e] && sh_rend_q[e] && !we_q[e]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sh_busy_q <= '0;
      sh_wcnt_q <= '0;
      sh_wend_q <= '0;
      sh_rend_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENT_N; e++) begin
        if (open_hit_o && row_ent_o == ENT_W'(e)) begin
          sh_busy_q[e]  <= 1'b1;
          sh_wcnt_q[e]  <= '0;
          sh_wend_q[e]  <= 1'b0;
          sh_rend_q[e]  <= 1'b0;
          sh_wlane_q[e] <= open_lane;
          sh_rlane_q[e] <= row_lane;
        end else begin
          if (we_q[e]) begin
            sh_wcnt_q[e] <= sh_wcnt_q[e] + 1'b1;
          end
          if (sh_busy_q[e] && wr_end_i[sh_wlane_q[e]]) begin
            sh_wend_q[e] <= 1'b1;
          end
          if (sh_busy_q[e] && rd_end_i[sh_rlane_q[e]] && rd_end_ent_i[sh_rlane_q[e]] == ENT_W'(e))
          begin
            sh_rend_q[e] <= 1'b1;
          end
          if (!busy_q[e]) begin
            sh_busy_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  a_open_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fwd_flat));

  a_open_row_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_flat != '0 |-> open_hit_o && $onehot(
      open_ack_o
  ) && key_ok && (fwd_flat & ~open_flat) == '0);

  a_open_hit_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_hit_o |-> fwd_flat != '0);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_hit_o |-> sh_free[row_ent_o]);

  for (genvar e = 0; e < ENT_N; e++) begin : g_ent
    a_write_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      we_q[e] |-> sh_busy_q[e] && wcnt_q[e] == sh_wcnt_q[e] && sh_wcnt_q[e] < WCNT_W'(WORDS));

    a_write_not_after_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_q[e] && sh_wend_q[e] |-> $past(
        sh_busy_q[e]
    ) && !$past(
        sh_wend_q[e]
    ));

    a_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_rd[e] |-> sh_busy_q[e] && !sh_rend_q[e] && !we_q[e] &&
          WCNT_W'(ent_raddr[e]) < sh_wcnt_q[e]);

    a_free_after_ends :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sh_busy_q[e] && !busy_q[e] |-> sh_wend_q[e] && sh_rend_q[e]);

    c_read_behind_write :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ent_rd[e] && !sh_wend_q[e]);
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    a_grant_own_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_o[l] |-> sh_busy_q[rd_ent_i[l]] && sh_rlane_q[rd_ent_i[l]] == LANE_W'(l));
  end

  c_all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &sh_busy_q);
endmodule : amp_seg_pbuf_chk
