// amp_fv_wdma_sts: formal harness of the write DMA's stream slots (amp_wdma_sts; SymbiYosys,
// wdma_sts.sby). Written from the write DMA page ("Status tracking") and the module header: a
// reference ring of the port's streams in open order, each with its closed flag, bursts not
// yet answered, bytes, overflow flag and first failing response. Environment (assumed, the
// packer's and the B path's side): an open only while a slot is free; burst and close events
// only for an open stream that is not closed (a burst may close with the stream), no more
// bursts pending than the counter holds; a B response only for a stream with a burst pending.
// 4 slots, 2-bit burst counters; bytes and responses free.
// Properties (SVA twins in amp_wdma_sts_sva): f_slot_avail (a slot is offered while fewer than
// STREAM_SLOTS streams are open, the next one in ring order), f_sts_valid (a status exactly
// when the oldest stream is closed with no burst pending: every write durable), f_sts_fields
// (its bytes, overflow, error and first failing response), f_sts_hold; the slots' state equal
// to the reference's (f_state, the inductive invariant).
module amp_fv_wdma_sts
  import amp_pkg::*;
#(
  parameter  int unsigned STREAM_SLOTS = 4,
  parameter  int unsigned PEND_W       = 2,
  localparam int unsigned SLOT_W       = $clog2(STREAM_SLOTS)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              alloc_i,
  input logic              burst_inc_i,
  input logic              close_i,
  input logic [SLOT_W-1:0] cur_slot_i,
  input logic [ LEN_W-1:0] close_bytes_i,
  input logic              close_overflow_i,
  input logic              b_done_i,
  input logic [SLOT_W-1:0] b_slot_i,
  input logic [       1:0] b_resp_i,
  input logic              sts_ready_i
);
  logic              slot_avail;
  logic [SLOT_W-1:0] slot_idx;
  logic              sts_valid;
  logic [ LEN_W-1:0] sts_bytes;
  logic              sts_overflow;
  logic              sts_err;
  logic [       1:0] sts_resp;

  amp_wdma_sts #(
    .STREAM_SLOTS(STREAM_SLOTS),
    .PEND_W      (PEND_W)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slot_avail_o    (slot_avail),
    .slot_idx_o      (slot_idx),
    .alloc_i         (alloc_i),
    .burst_inc_i     (burst_inc_i),
    .close_i         (close_i),
    .cur_slot_i      (cur_slot_i),
    .close_bytes_i   (close_bytes_i),
    .close_overflow_i(close_overflow_i),
    .b_done_i        (b_done_i),
    .b_slot_i        (b_slot_i),
    .b_resp_i        (b_resp_i),
    .sts_valid_o     (sts_valid),
    .sts_ready_i     (sts_ready_i),
    .sts_bytes_o     (sts_bytes),
    .sts_overflow_o  (sts_overflow),
    .sts_err_o       (sts_err),
    .sts_resp_o      (sts_resp)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end

  // Reference ring: oldest stream, streams open, and per slot the stream's state.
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
  logic                                hold_q;
  logic [       LEN_W-1:0]             hold_bytes_q;
  logic [             3:0]             hold_flags_q;

  assign g_tail   = g_head_q + SLOT_W'(g_num_q);
  assign g_sts    = (g_num_q != '0) && g_closed_q[g_head_q] && (g_pend_q[g_head_q] == '0);
  assign sts_fire = sts_valid && sts_ready_i;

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
      hold_q   <= 1'b0;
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
      hold_q <= sts_valid && !sts_ready_i;
    end
    hold_bytes_q <= sts_bytes;
    hold_flags_q <= {sts_overflow, sts_err, sts_resp};
  end

  // Environment
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !f_init_q) begin
      if (alloc_i) begin
        assume (slot_avail);
      end
      if (burst_inc_i || close_i) begin
        assume (g_open[cur_slot_i] && !g_closed_q[cur_slot_i]);
      end
      if (burst_inc_i) begin
        assume (g_pend_q[cur_slot_i] != '1);
      end
      if (b_done_i) begin
        assume (g_open[b_slot_i] && g_pend_q[b_slot_i] != '0);
      end
    end
  end

  // The slots' state against the reference (open slots; closed fields of closed slots).
  logic state_ok;
  always_comb begin
    state_ok = (u_dut.head_q == g_head_q) && (u_dut.tail_q == g_tail);
    for (int unsigned s = 0; s < STREAM_SLOTS; s++) begin
      state_ok &= (u_dut.used_q[s] == g_open[s]);
      if (g_open[s]) begin
        state_ok &= (u_dut.closed_q[s] == g_closed_q[s]) && (u_dut.pend_q[s] == g_pend_q[s]) &&
            (u_dut.err_q[s] == g_err_q[s]) && (u_dut.resp_q[s] == g_resp_q[s]);
        if (g_closed_q[s]) begin
          state_ok &= (u_dut.bytes_q[s] == g_bytes_q[s]) && (u_dut.overflow_q[s] == g_ovf_q[s]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_state : assert (state_ok && 32'(g_num_q) <= STREAM_SLOTS);
      f_slot_avail :
      assert (slot_avail == (32'(g_num_q) < STREAM_SLOTS) && (!slot_avail || slot_idx == g_tail));
      f_sts_valid : assert (sts_valid == g_sts);
      f_sts_fields :
      assert (!sts_valid || (sts_bytes == g_bytes_q[g_head_q] &&
                             sts_overflow == g_ovf_q[g_head_q] && sts_err == g_err_q[g_head_q] &&
                             sts_resp == g_resp_q[g_head_q]));
      f_sts_hold :
      assert (!hold_q || (sts_valid && sts_bytes == hold_bytes_q &&
                           {sts_overflow, sts_err, sts_resp} == hold_flags_q));
    end
  end
endmodule : amp_fv_wdma_sts
