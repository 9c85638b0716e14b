// amp_qm_fetch_chk: bound checker of the fetch pipeline (amp_qm_fetch), passive.
// Checks: an issued fetch has 1 to 4 descriptors, no more than the free credits and the
// descriptors available, and ends at or before the ring wrap; no push into a full command or
// return queue; no return beat without a command in the return queue; rsp_last only on the last
// beat of the command's last descriptor (and never before it); the fetch arbiter's grant is
// one-hot, requested, and matches its index (checked by amp_qm_fetch_arb_chk).
module amp_qm_fetch_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned CREDIT_W   = $clog2(DCACHE_ENTRIES + 1),
  localparam int unsigned DESC_BEATS = DESC_BYTES / DATA_BYTES,
  localparam int unsigned BEAT_W     = (DESC_BEATS > 1) ? $clog2(DESC_BEATS) : 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  // Stage C
  input logic                issue,
  input logic [         2:0] issue_n,
  input logic [CREDIT_W-1:0] credits,
  input logic [   PTR_W-1:0] fc_mask,
  input logic [   PTR_W-1:0] fc_fptr,
  input logic [   PTR_W-1:0] fc_avail,
  // Queues
  input logic                cmdq_push_ready,
  input logic                cmd_fire,
  input logic                retq_push_ready,
  input logic                retq_valid,
  input logic [         2:0] retq_n,
  // Receive
  input logic                rsp_fire,
  input logic                rsp_last,
  input logic                rsp_err,
  input logic [  BEAT_W-1:0] beat,
  input logic [         2:0] dcnt
);
  logic beat_last;
  assign beat_last = (beat == BEAT_W'(DESC_BEATS - 1));

  a_issue_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue |-> (issue_n >= 3'd1) && (issue_n <= 3'd4) &&
                             (CREDIT_W'(issue_n) <= credits) && (PTR_W'(issue_n) <= fc_avail) &&
                             ((32'(fc_fptr) + 32'(issue_n)) <= (32'(fc_mask) + 32'd1)));
  a_cmdq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> cmdq_push_ready);
  a_retq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |-> retq_push_ready);
  a_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_fire |-> retq_valid);
  a_rsp_last_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_fire && rsp_last && !rsp_err |-> beat_last && (dcnt == retq_n - 3'd1));
  a_rsp_not_past_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_fire && !rsp_last && !rsp_err && beat_last |-> (dcnt < retq_n - 3'd1));
endmodule : amp_qm_fetch_chk
