// amp_seg_comb_chk: checker bound to amp_seg_comb (checksum combine per job slot), written from
// the segment unit page: a slot starts with a segment count of 1 to SEG_MAX = 2 * JOB_SLOTS (the
// conveyor's largest, JOB_SLOTS = NUM_CLANES); it takes at most that
// many contributions (counted at the input) until its next start; its count output never passes
// the segment count, and done is high exactly when the count has reached it. Covers: a slot done
// with four contributions, a slot done with SEG_MAX contributions.
module amp_seg_comb_chk
  import amp_pkg::*;
#(
  parameter  int unsigned JOB_SLOTS = 4,
  parameter  int unsigned CNT_W     = 4,
  localparam int unsigned SEG_MAX   = 2 * JOB_SLOTS,
  localparam int unsigned SLOT_W    = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic [JOB_SLOTS-1:0]            slot_start_i,
  input logic [    CNT_W-1:0]            seg_cnt_i,
  input logic                            in_valid_i,
  input logic [   SLOT_W-1:0]            in_slot_i,
  input logic [JOB_SLOTS-1:0]            done_o,
  input logic [JOB_SLOTS-1:0][CNT_W-1:0] cnt_o
);
  logic [CNT_W-1:0] need_q[JOB_SLOTS];
  logic [CNT_W:0] seen_q[JOB_SLOTS];  // contributions taken at the input since the slot's start
  logic started_q[JOB_SLOTS];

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
          seen_q[s] <= seen_q[s] + 1'b1;
        end
      end
    end
  end

  a_seg_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_start_i != '0 |-> seg_cnt_i != '0 && 32'(seg_cnt_i) <= SEG_MAX);

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_contrib_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && in_slot_i == SLOT_W'(s) && !slot_start_i[s] |-> started_q[s]);
    a_contrib_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] |-> seen_q[s] <= (CNT_W + 1)'(need_q[s]));
    a_cnt_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] && !slot_start_i[s] |-> cnt_o[s] <= need_q[s]);
    a_done_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] |-> done_o[s] == (cnt_o[s] == need_q[s]));
    c_four :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] && done_o[s] && 32'(need_q[s]) == 4);
    c_max :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        started_q[s] && done_o[s] && 32'(need_q[s]) == SEG_MAX);
  end
endmodule : amp_seg_comb_chk
