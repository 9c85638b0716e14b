// amp_seg_comb_chk: checker bound to amp_seg_comb (checksum combine per job slot), written from
// the segment unit page: a slot starts with a segment count of 1, 2 or 4; it takes at most that
// many contributions (counted at the input) until its next start; its count output never passes
// the segment count, and done is high exactly when the count has reached it. Covers: a slot done
// with four contributions.
module amp_seg_comb_chk
  import amp_pkg::*;
#(
  parameter  int unsigned JOB_SLOTS = 4,
  localparam int unsigned SLOT_W    = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic [JOB_SLOTS-1:0]      slot_start_i,
  input logic [          2:0]      seg_cnt_i,
  input logic                      in_valid_i,
  input logic [   SLOT_W-1:0]      in_slot_i,
  input logic [JOB_SLOTS-1:0]      done_o,
  input logic [JOB_SLOTS-1:0][2:0] cnt_o
);
  logic [2:0] need_q   [JOB_SLOTS];
  logic [3:0] seen_q   [JOB_SLOTS];  // contributions taken at the input since the slot's start
  logic       started_q[JOB_SLOTS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        started_q[s] <= 1'b0;
        seen_q[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (slot_start_i[s]) begin
          started_q[s] <= 1'b1;
          need_q[s]    <= seg_cnt_i;
          seen_q[s]    <= '0;
        end else if (in_valid_i && in_slot_i == SLOT_W'(s)) begin
          seen_q[s] <= seen_q[s] + 4'd1;
        end
      end
    end
  end

  a_seg_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_start_i != '0 |-> seg_cnt_i == 3'd1 || seg_cnt_i == 3'd2 || seg_cnt_i == 3'd4);

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_contrib_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && in_slot_i == SLOT_W'(s) && !slot_start_i[s] |-> started_q[s]);
    a_contrib_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] |-> seen_q[s] <= 4'(need_q[s]));
    a_cnt_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] && !slot_start_i[s] |-> cnt_o[s] <= need_q[s]);
    a_done_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] |-> done_o[s] == (cnt_o[s] == need_q[s]));
    c_four :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] && done_o[s] && need_q[s] == 3'd4);
  end
endmodule : amp_seg_comb_chk
