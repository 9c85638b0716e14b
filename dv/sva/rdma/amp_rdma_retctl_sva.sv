// amp_rdma_retctl_sva: checker of a read DMA port's return control (bound to amp_rdma_retctl).
// Output credits stay within the output FIFO capacity and are never spent beyond what is left;
// items in the shared pipeline stay within its depth; an ID is freed only for a burst entry;
// a read is only of an arrived beat; the cancel is raised only while discarding. Covers: an
// error beat issued, a discard, an abort with bursts in the queue, the output credits used up.
module amp_rdma_retctl_sva
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned CREDITS = RD_OUT_DEPTH + 1,
  localparam int unsigned CR_W    = $clog2(CREDITS + 1)
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            abort_i,
  input logic [CR_W-1:0] cr_q,
  input logic [CR_W-1:0] cr_use,
  input logic            out_pop_i,
  input logic [     2:0] fly_q,
  input logic            free_valid_o,
  input logic            is_burst,
  input logic            h0_valid_q,
  input logic            granted,
  input logic            act_read,
  input logic            act_err,
  input logic            beat_ok,
  input logic            discard_q,
  input logic            drain_q,
  input logic            cancel_valid_q,
  input logic            bq_head_valid
);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cr_q <= CR_W'(CREDITS));
  a_credit_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cr_use <= cr_q);
  a_credit_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      out_pop_i |-> 32'(cr_q) - 32'(cr_use) < CREDITS);
  a_fly_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fly_q <= 3'd5);
  a_free_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> h0_valid_q && is_burst);
  a_read_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted && act_read |-> beat_ok);
  a_cancel_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_valid_q |-> discard_q);
  c_error_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) granted && act_err);
  c_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) discard_q && h0_valid_q && is_burst);
  c_abort_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && (h0_valid_q || bq_head_valid));
  c_drain_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_q && h0_valid_q && is_burst);
  c_credits_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cr_q < CR_W'(2));
endmodule : amp_rdma_retctl_sva
