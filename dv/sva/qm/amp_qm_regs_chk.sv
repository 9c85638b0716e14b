// amp_qm_regs_chk: bound checker of the queue state (amp_qm_regs), passive.
// Checks per queue: the outstanding-fetch count stays within 0 .. DCACHE_ENTRIES and never
// underflows; the fetch pointer and QHEAD stay below the ring size; a fetch is issued only for
// an eligible queue.
module amp_qm_regs_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned FOUT_W     = $clog2(DCACHE_ENTRIES + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [    FOUT_W-1:0] fout   [NUM_QUEUES],
  input logic [     PTR_W-1:0] fptr   [NUM_QUEUES],
  input logic [     PTR_W-1:0] head   [NUM_QUEUES],
  input logic [     PTR_W-1:0] mask   [NUM_QUEUES],
  input logic                  fret,
  input logic [    QIDX_W-1:0] fret_q,
  input logic                  issue,
  input logic [    QIDX_W-1:0] issue_q,
  input logic [NUM_QUEUES-1:0] elig
);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q
    a_fout_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fout[q]) <= DCACHE_ENTRIES);
    a_fout_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fret && fret_q == QIDX_W'(q) |-> (fout[q] != '0));
    a_ptr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((fptr[q] & ~mask[q]) == '0) && ((head[q] & ~mask[q]) == '0));
  end
  a_issue_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> elig[issue_q]);
endmodule : amp_qm_regs_chk
