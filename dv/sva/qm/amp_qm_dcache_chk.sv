// amp_qm_dcache_chk: bound checker of the descriptor cache (amp_qm_dcache), passive.
// Checks: allocation only with a free entry and of a free entry; credits plus allocated entries
// never above DCACHE_ENTRIES; every per-queue entry count equals the number of allocated entries
// of that queue; a queue with entries has exactly one oldest entry (no order link); state
// changes only from the expected state (dispatch selection from a dispatchable entry, port
// handshake from ENT_DISP, done from ENT_RUN, record selection from a candidate, MSI wait from
// ENT_REC); done grants one-hot or zero. Several entries of a queue may be in the record and
// MSI states; their order and retirement are checked by amp_qm_order_chk. The state encoding
// below is that of ent_state_e.
module amp_qm_dcache_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NUM_SRC    = 3,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned CREDIT_W   = $clog2(DCACHE_ENTRIES + 1)
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  // Entry state and links
  input logic [    NENT-1:0][       2:0] state,
  input logic [    NENT-1:0]             has_prev,
  input logic [    NENT-1:0][QIDX_W-1:0] queue,
  input logic [CREDIT_W-1:0]             cnt          [NUM_QUEUES],
  input logic [CREDIT_W-1:0]             credits,
  // Allocation
  input logic                            alloc_do,
  input logic [   TAG_W-1:0]             alloc_tag,
  input logic [    NENT-1:0]             free_vec,
  // Dispatch
  input logic                            disp_take,
  input logic [   TAG_W-1:0]             disp_take_tag,
  input logic [    NENT-1:0]             disp_ok,
  input logic [    NENT-1:0]             disp_run,
  // Done intake
  input logic [ NUM_SRC-1:0]             done_valid,
  input logic [ NUM_SRC-1:0]             done_ready,
  input logic [ NUM_SRC-1:0][ TAG_W-1:0] done_tag,
  input logic                            dn_valid,
  input logic [   TAG_W-1:0]             dn_tag,
  // Completion
  input logic                            rec_take,
  input logic [   TAG_W-1:0]             rec_take_tag,
  input logic [    NENT-1:0]             rec_cand,
  input logic                            msi_wait,
  input logic [   TAG_W-1:0]             msi_wait_tag
);
  localparam logic [2:0] S_FREE = 3'd0;
  localparam logic [2:0] S_DISP = 3'd2;
  localparam logic [2:0] S_RUN = 3'd3;
  localparam logic [2:0] S_REC = 3'd5;

  int unsigned n_alloc;
  int unsigned cnt_sum;
  logic        cnt_match;
  logic        oldest_ok;

  always_comb begin
    n_alloc = 0;
    for (int unsigned e = 0; e < NENT; e++) begin
      if (state[e] != S_FREE) n_alloc++;
    end
  end

  always_comb begin
    cnt_sum   = 0;
    cnt_match = 1'b1;
    oldest_ok = 1'b1;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      int unsigned n_q;
      int unsigned n_oldest;
      n_q = 0;
      n_oldest = 0;
      for (int unsigned e = 0; e < NENT; e++) begin
        if (state[e] != S_FREE && queue[e] == QIDX_W'(q)) begin
          n_q++;
          if (!has_prev[e]) n_oldest++;
        end
      end
      cnt_sum += 32'(cnt[q]);
      if (n_q != 32'(cnt[q])) cnt_match = 1'b0;
      if (n_q != 0 && n_oldest != 1) oldest_ok = 1'b0;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_do |-> (free_vec != '0) && (state[alloc_tag] == S_FREE));
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(credits) + n_alloc) <= NENT);
  a_cnt_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_sum == n_alloc);
  a_cnt_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_match);
  a_one_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_ok);

  a_disp_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_take |-> disp_ok[disp_take_tag]);
  for (genvar e = 0; e < NENT; e++) begin : g_ent
    a_disp_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni) disp_run[e] |-> state[e] == S_DISP);
  end
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    a_done_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_valid[s] && done_ready[s] |-> state[done_tag[s]] == S_RUN);
  end
  a_done_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_ready));
  a_dn_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_valid |-> state[dn_tag] == S_RUN);
  a_rec_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_take |-> rec_cand[rec_take_tag]);
  a_msi_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   msi_wait |-> state[msi_wait_tag] == S_REC);
endmodule : amp_qm_dcache_chk
