// amp_wdma_ids_sva: checker of the write ID free list, bound into every amp_wdma_ids.
// No allocation without a free ID, no free-list push when full or pop when empty, the free
// count equals unused fresh IDs plus the free-list level, allocated IDs below OUTSTANDING.
// Cover point: every ID allocated.
module amp_wdma_ids_sva
  import amp_pkg::*;
#(
  parameter  int unsigned OUTSTANDING = 32,
  localparam int unsigned FCNT_W      = $clog2(OUTSTANDING + 1)
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                alloc_i,
  input logic [AXI_ID_W-1:0] alloc_id_o,
  input logic [  FCNT_W-1:0] free_cnt_q,
  input logic [  FCNT_W-1:0] fresh_q,
  input logic                fresh_left,
  input logic                fl_valid,
  input logic                fl_pop,
  input logic                fl_push_ready,
  input logic [  FCNT_W-1:0] fl_level,
  input logic                b1_valid_q
);
  a_alloc_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_cnt_q != '0);
  a_fl_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b1_valid_q |-> fl_push_ready);
  a_fl_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl_pop |-> fl_valid);
  a_free_cnt_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free_cnt_q) == OUTSTANDING - 32'(fresh_q) + 32'(fl_level));
  a_alloc_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> 32'(alloc_id_o) < OUTSTANDING);
  a_fresh_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i && fresh_left |-> 32'(alloc_id_o) == 32'(fresh_q));

  c_all_ids_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_cnt_q == '0);
endmodule : amp_wdma_ids_sva
