// amp_wdma_wch_sva: checker of the W engine, bound into every amp_wdma_wch.
// No W queue push when full or pop when empty, no read return into a full output queue (data
// never lost), buffer reads one-hot. Cover points: W queue full, output queue full.
module amp_wdma_wch_sva #(
  parameter  int unsigned NUM_PORTS = 8,
  parameter  int unsigned WQ_DEPTH  = 4,
  localparam int unsigned WQL_W     = $clog2(WQ_DEPTH + 1)
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 wq_push_i,
  input logic                 wq_ready_o,
  input logic                 wq_push_ready,
  input logic                 wq_valid,
  input logic                 wq_pop,
  input logic [    WQL_W-1:0] wq_level,
  input logic                 rd_pend_q,
  input logic                 wf_push_ready,
  input logic [          1:0] wf_level,
  input logic [NUM_PORTS-1:0] rd_en_o
);
  a_wq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push_i |-> wq_ready_o && wq_push_ready);
  a_wq_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_pop |-> wq_valid);
  a_wf_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pend_q |-> wf_push_ready);
  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_en_o));

  c_wq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(wq_level) == WQ_DEPTH);
  c_wf_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wf_level == 2'd3);
endmodule : amp_wdma_wch_sva
