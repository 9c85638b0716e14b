// amp_qm_stateful_chk: checker of the queue manager's stateful dispatch rule, bound into amp_qm
// (passive). A decompress job without flag_first is handed to an inflate lane only after every
// earlier job of its queue has retired (record written, entry freed). The checker numbers the
// cache allocations of each queue itself (an entry takes its queue's allocation count) and counts
// the retirements of each queue; at the dispatch handshake of a continuing job its number must
// equal its queue's retirement count. A queue error drops the queue's entries outside the normal
// retirement: the queue's counts restart once the queue holds no entry.
module amp_qm_stateful_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NPORT      = 3,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned SEQ_W      = 8
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  // Cache allocation and retirement
  input logic                              alloc_do,
  input logic  [     TAG_W-1:0]            alloc_tag,
  input logic  [    QIDX_W-1:0]            alloc_q,
  input logic                              retire,
  input logic  [     TAG_W-1:0]            retire_tag,
  input logic                              cerr,
  input logic  [    QIDX_W-1:0]            cerr_q,
  input logic  [NUM_QUEUES-1:0]            q_busy,
  // Dispatch port handshakes (port 0 compress, 1 .. inflate lanes)
  input logic  [     NPORT-1:0]            job_valid,
  input logic  [     NPORT-1:0]            job_ready,
  input logic  [     NPORT-1:0][TAG_W-1:0] job_tag,
  input desc_t [     NPORT-1:0]            job_desc
);
  logic [     SEQ_W-1:0] alloc_cnt_q[NUM_QUEUES];
  logic [     SEQ_W-1:0] ret_cnt_q  [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] sync_q;
  logic [     SEQ_W-1:0] seq_q      [      NENT];
  logic [    QIDX_W-1:0] entq_q     [      NENT];
  logic [     NPORT-1:0] cont_fire;
  logic [     NPORT-1:0] order_ok;
  logic                  chk_off;

  assign chk_off = !rst_ni || ($realtime == 0.0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        alloc_cnt_q[q] <= '0;
        ret_cnt_q[q]   <= '0;
      end
      sync_q <= '1;
      for (int unsigned e = 0; e < NENT; e++) begin
        seq_q[e]  <= '0;
        entq_q[e] <= '0;
      end
    end else begin
      if (alloc_do) begin
        seq_q[alloc_tag]     <= alloc_cnt_q[alloc_q];
        entq_q[alloc_tag]    <= alloc_q;
        alloc_cnt_q[alloc_q] <= alloc_cnt_q[alloc_q] + 1'b1;
      end
      if (retire) begin
        ret_cnt_q[entq_q[retire_tag]] <= ret_cnt_q[entq_q[retire_tag]] + 1'b1;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (cerr && cerr_q == QIDX_W'(q)) begin
          sync_q[q] <= 1'b0;
        end else if (!sync_q[q] && !q_busy[q] && !(alloc_do && alloc_q == QIDX_W'(q))) begin
          sync_q[q]      <= 1'b1;
          alloc_cnt_q[q] <= '0;
          ret_cnt_q[q]   <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NPORT; p++) begin
      cont_fire[p] = job_valid[p] && job_ready[p] &&
                     (job_desc[p].ctrl.opcode == OP_DECOMPRESS) &&
                     !job_desc[p].ctrl.flag_first;
      order_ok[p] = !sync_q[entq_q[job_tag[p]]] ||
                    (seq_q[job_tag[p]] == ret_cnt_q[entq_q[job_tag[p]]]);
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_cont_after_earlier :
    assert property (@(posedge clk_i) disable iff (chk_off) cont_fire[p] |-> order_ok[p]);
    c_cont_dispatch :
    cover property (@(posedge clk_i) disable iff (chk_off) cont_fire[p]);
  end
endmodule : amp_qm_stateful_chk
