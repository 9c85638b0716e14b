// amp_wdma_sts_sva: checker of one port's stream slots, bound into every amp_wdma_sts.
// Allocation only of a free slot; burst, close and B events only on used slots; no burst
// count overflow or underflow; no burst counted on a closed slot; a presented status stays
// valid and stable until taken. Cover points: all slots used, a status held by the writer.
// On a reference ring of the port's streams in open order (the SVA twins of the formal proof
// dv/formal/wdma_sts.sby): a slot is offered while fewer than STREAM_SLOTS streams are open,
// the next one in ring order; a status is presented exactly when the oldest stream is closed
// with no burst pending (every write durable), with that stream's bytes, overflow flag, error
// flag and first failing response; the slots' state is the reference's.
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
  input logic [      SLOT_W-1:0]             slot_idx_o,
  input logic                                alloc_i,
  input logic                                burst_inc_i,
  input logic                                close_i,
  input logic [      SLOT_W-1:0]             cur_slot_i,
  input logic                                b_done_i,
  input logic [       LEN_W-1:0]             close_bytes_i,
  input logic                                close_overflow_i,
  input logic [      SLOT_W-1:0]             b_slot_i,
  input logic [             1:0]             b_resp_i,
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

  // Reference ring
  localparam int unsigned N_W = $clog2(STREAM_SLOTS + 1);

  logic [      SLOT_W-1:0]             g_head_q;
  logic [         N_W-1:0]             g_num_q;
  logic [STREAM_SLOTS-1:0]             g_open;
  logic [STREAM_SLOTS-1:0]             g_closed_q;
  logic [STREAM_SLOTS-1:0][PEND_W-1:0] g_pend_q;
  logic [STREAM_SLOTS-1:0][ LEN_W-1:0] g_bytes_q;
  logic [STREAM_SLOTS-1:0]             g_ovf_q;
  logic [STREAM_SLOTS-1:0]             g_err_q;
  logic [STREAM_SLOTS-1:0][       1:0] g_resp_q;
  logic [      SLOT_W-1:0]             g_tail;
  logic                                g_sts;
  logic                                sts_fire;

  assign g_tail   = g_head_q + SLOT_W'(g_num_q);
  assign g_sts    = (g_num_q != '0) && g_closed_q[g_head_q] && (g_pend_q[g_head_q] == '0);
  assign sts_fire = sts_valid_o && sts_ready_i;

  always_comb begin
    for (int unsigned s = 0; s < STREAM_SLOTS; s++) begin
      g_open[s] = (SLOT_W'(SLOT_W'(s) - g_head_q) < SLOT_W'(g_num_q)) ||
          (32'(g_num_q) == STREAM_SLOTS);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      g_head_q <= '0;
      g_num_q  <= '0;
    end else begin
      g_num_q  <= g_num_q + N_W'(alloc_i) - N_W'(sts_fire);
      g_head_q <= g_head_q + SLOT_W'(sts_fire);
      for (int unsigned s = 0; s < STREAM_SLOTS; s++) begin
        if (alloc_i && g_tail == SLOT_W'(s)) begin
          g_closed_q[s] <= 1'b0;
          g_pend_q[s]   <= '0;
          g_err_q[s]    <= 1'b0;
          g_resp_q[s]   <= AXI_RESP_OKAY;
        end else begin
          if (close_i && cur_slot_i == SLOT_W'(s)) begin
            g_closed_q[s] <= 1'b1;
          end
          g_pend_q[s] <= g_pend_q[s] + PEND_W'(burst_inc_i && cur_slot_i == SLOT_W'(s)) -
              PEND_W'(b_done_i && b_slot_i == SLOT_W'(s));
          if (b_done_i && b_slot_i == SLOT_W'(s) && b_resp_i[1] && !g_err_q[s]) begin
            g_err_q[s]  <= 1'b1;
            g_resp_q[s] <= b_resp_i;
          end
        end
        if (close_i && cur_slot_i == SLOT_W'(s)) begin
          g_bytes_q[s] <= close_bytes_i;
          g_ovf_q[s]   <= close_overflow_i;
        end
      end
    end
  end

  logic state_ok;
  always_comb begin
    state_ok = 1'b1;
    for (int unsigned s = 0; s < STREAM_SLOTS; s++) begin
      state_ok &= (used_q[s] == g_open[s]);
      if (g_open[s]) begin
        state_ok &= (closed_q[s] == g_closed_q[s]) && (pend_q[s] == g_pend_q[s]);
      end
    end
  end

  a_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok && 32'(g_num_q) <= STREAM_SLOTS);
  a_slot_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_avail_o == (32'(g_num_q) < STREAM_SLOTS) && (!slot_avail_o || slot_idx_o == g_tail));
  a_sts_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sts_valid_o == g_sts);
  a_sts_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sts_valid_o |-> sts_bytes_o == g_bytes_q[g_head_q] && sts_overflow_o == g_ovf_q[g_head_q] &&
      sts_err_o == g_err_q[g_head_q] && sts_resp_o == g_resp_q[g_head_q]);

  c_slots_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used_q == '1);
  c_sts_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sts_valid_o && !sts_ready_i);
endmodule : amp_wdma_sts_sva
