// amp_wdma_sts_sva: checker of one port's stream slots, bound into every amp_wdma_sts.
// Allocation only of a free slot; burst, close and B events only on used slots; no burst
// count overflow or underflow; no burst counted on a closed slot; a presented status stays
// valid and stable until taken. Cover points: all slots used, a status held by the writer.
module amp_wdma_sts_sva
  import amp_pkg::*;
#(
  parameter  int unsigned STREAM_SLOTS = 4,
  parameter  int unsigned PEND_W       = 7,
  localparam int unsigned SLOT_W       = $clog2(STREAM_SLOTS)
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                slot_avail_o,
  input logic                                alloc_i,
  input logic                                burst_inc_i,
  input logic                                close_i,
  input logic [      SLOT_W-1:0]             cur_slot_i,
  input logic                                b_done_i,
  input logic [      SLOT_W-1:0]             b_slot_i,
  input logic [STREAM_SLOTS-1:0]             used_q,
  input logic [STREAM_SLOTS-1:0]             closed_q,
  input logic [STREAM_SLOTS-1:0][PEND_W-1:0] pend_q,
  input logic                                sts_valid_o,
  input logic                                sts_ready_i,
  input logic [       LEN_W-1:0]             sts_bytes_o,
  input logic                                sts_overflow_o,
  input logic                                sts_err_o,
  input logic [             1:0]             sts_resp_o
);
  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> slot_avail_o);
  a_inc_used_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_inc_i |-> used_q[cur_slot_i] && !closed_q[cur_slot_i]);
  a_close_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_i |-> used_q[cur_slot_i] && !closed_q[cur_slot_i]);
  a_dec_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_done_i |-> used_q[b_slot_i] && (pend_q[b_slot_i] != '0
      || (burst_inc_i && cur_slot_i == b_slot_i)));
  a_inc_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_inc_i |-> pend_q[cur_slot_i] != '1);
  a_sts_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sts_valid_o && !sts_ready_i |=> sts_valid_o && $stable(
      sts_bytes_o
  ) && $stable(
      sts_overflow_o
  ) && $stable(
      sts_err_o
  ) && $stable(
      sts_resp_o
  ));

  c_slots_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used_q == '1);
  c_sts_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sts_valid_o && !sts_ready_i);
endmodule : amp_wdma_sts_sva
