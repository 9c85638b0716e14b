// amp_dbg_perf: performance counters. NUM_COUNTERS 64-bit counters, each adding the amount of
// its selected event (PERF_SEL) from the registered event bus every cycle unless frozen.
// A counter is four 16-bit parts with registered carries between them (no add wider than
// 16 bits); its value is the parts plus the pending carries. A carry out of the top part
// sets the counter's overflow flag and pulses ovf_evt_o. SNAPSHOT copies parts and carries
// of every counter into its shadow in one cycle; a shadow read resolves the carries in three
// 16-bit stages.
// Only the bus bits of EVT_USED are counted (the others are zero by construction).
// Latency: the selected amount is registered (1 cycle) and added the next cycle; a shadow
// read (rd_req_i) returns rd_valid_o 4 cycles later with the exact shadow value.
// Handshakes: none; strobes are one-cycle pulses from the register block.
module amp_dbg_perf
  import amp_pkg::*;
#(
  parameter int unsigned NUM_COUNTERS = SRV_NUM_COUNTERS,
  // Bus bits that can be non-zero (amp_dbg); the selects are built for these bits only
  parameter logic [(1 << EVT_SEL_W)-1:0][7:0] EVT_USED = '1,
  localparam int unsigned N_EVT = 1 << EVT_SEL_W,
  localparam int unsigned IDX_W = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // Registered event bus (amount per cycle of event select value e)
  input  logic [       N_EVT-1:0][          7:0] evt_i,
  // Control strobes and levels from the register block
  input  logic                                   freeze_i,
  input  logic                                   snapshot_i,
  input  logic                                   clear_i,
  input  logic                                   sel_we_i,
  input  logic [       IDX_W-1:0]                sel_idx_i,
  input  logic [   EVT_SEL_W-1:0]                sel_wdata_i,
  input  logic                                   load_i,
  input  logic [       IDX_W-1:0]                load_idx_i,
  input  logic [            63:0]                load_value_i,
  input  logic [NUM_COUNTERS-1:0]                ovf_clr_i,
  // Shadow read
  input  logic                                   rd_req_i,
  input  logic [       IDX_W-1:0]                rd_idx_i,
  output logic                                   rd_valid_o,
  output logic [            63:0]                rd_value_o,
  // State for register reads
  output logic [NUM_COUNTERS-1:0][EVT_SEL_W-1:0] sel_o,
  output logic [NUM_COUNTERS-1:0]                ovf_o,
  // COUNTER_OVF event
  output logic                                   ovf_evt_o
);
  localparam int unsigned PART_W = 16;
  localparam int unsigned N_PARTS = 4;

  if (NUM_COUNTERS < 1 || NUM_COUNTERS > 48) begin : g_check_counters
    $error("amp_dbg_perf: NUM_COUNTERS must be 1 to 48");
  end

  // Raw counter state: {c2, c1, c0, p3, p2, p1, p0}
  typedef struct packed {
    logic [N_PARTS-2:0]             carry;
    logic [N_PARTS-1:0][PART_W-1:0] part;
  } raw_cnt_t;

  raw_cnt_t [NUM_COUNTERS-1:0]                cnt_q;
  raw_cnt_t [NUM_COUNTERS-1:0]                shadow_q;
  logic     [NUM_COUNTERS-1:0][EVT_SEL_W-1:0] sel_q;
  logic     [NUM_COUNTERS-1:0][          7:0] inc_q;
  logic     [NUM_COUNTERS-1:0]                wrap;
  logic     [NUM_COUNTERS-1:0]                ovf_q;
  logic                                       ovf_evt_q;
  logic     [       N_EVT-1:0][          7:0] evt_used;

  // Bits that are zero by construction are constants here, so that each counter's select
  // (an N_EVT-to-1 multiplexer of 8 bits) reduces to the events the bus carries.
  assign evt_used = evt_i & EVT_USED;

  // -------------------------------------------------------------------------------------------
  // Selects and increment registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_q <= '0;
      inc_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
        if (sel_we_i && (32'(sel_idx_i) == n)) begin
          sel_q[n] <= sel_wdata_i;
        end
        inc_q[n] <= evt_used[sel_q[n]];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Counters: one 16-bit add per part, carries registered between parts
  // -------------------------------------------------------------------------------------------
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_cnt
    raw_cnt_t            next;
    logic     [PART_W:0] sum0;
    logic     [PART_W:0] sum1;
    logic     [PART_W:0] sum2;
    logic     [PART_W:0] sum3;
    logic     [     7:0] inc;

    assign inc  = freeze_i ? 8'd0 : inc_q[n];
    assign sum0 = {1'b0, cnt_q[n].part[0]} + (PART_W + 1)'(inc);
    assign sum1 = {1'b0, cnt_q[n].part[1]} + (PART_W + 1)'(cnt_q[n].carry[0]);
    assign sum2 = {1'b0, cnt_q[n].part[2]} + (PART_W + 1)'(cnt_q[n].carry[1]);
    assign sum3 = {1'b0, cnt_q[n].part[3]} + (PART_W + 1)'(cnt_q[n].carry[2]);

    always_comb begin
      next.part[0]  = sum0[PART_W-1:0];
      next.part[1]  = sum1[PART_W-1:0];
      next.part[2]  = sum2[PART_W-1:0];
      next.part[3]  = sum3[PART_W-1:0];
      next.carry[0] = sum0[PART_W];
      next.carry[1] = sum1[PART_W];
      next.carry[2] = sum2[PART_W];
    end

    assign wrap[n] = sum3[PART_W] & ~clear_i & ~(load_i & (32'(load_idx_i) == n));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cnt_q[n]    <= '0;
        shadow_q[n] <= '0;
      end else begin
        // SNAPSHOT takes the value before a CLEAR or load of the same cycle; with both, the
        // shadow keeps the snapshot and only the counter is cleared.
        if (snapshot_i) begin
          shadow_q[n] <= cnt_q[n];
        end else if (clear_i) begin
          shadow_q[n] <= '0;
        end
        if (clear_i) begin
          cnt_q[n] <= '0;
        end else if (load_i && (32'(load_idx_i) == n)) begin
          cnt_q[n].part    <= load_value_i;
          cnt_q[n].carry   <= '0;
          shadow_q[n].part <= load_value_i;
          shadow_q[n].carry <= '0;
        end else begin
          cnt_q[n] <= next;
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Overflow flags (W1C; a wrap in the cycle of the clear wins) and the interrupt event
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_q     <= '0;
      ovf_evt_q <= 1'b0;
    end else begin
      if (clear_i) begin
        ovf_q <= '0;
      end else begin
        ovf_q <= (ovf_q & ~ovf_clr_i) | wrap;
      end
      ovf_evt_q <= |wrap;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Shadow read: select, then resolve the carries of parts 1, 2 and 3 in turn
  // -------------------------------------------------------------------------------------------
  raw_cnt_t              rd_raw_q;
  logic     [       3:0] rd_vld_q;
  logic     [PART_W-1:0] rd_p1_q;
  logic                  rd_k1_q;
  logic     [PART_W-1:0] rd_p2_q;
  logic                  rd_k2_q;
  logic     [      63:0] rd_value_q;
  logic     [  PART_W:0] rd_sum1;
  logic     [  PART_W:0] rd_sum2;
  logic     [PART_W-1:0] rd_sum3;

  assign rd_sum1 = {1'b0, rd_raw_q.part[1]} + (PART_W + 1)'(rd_raw_q.carry[0]);
  assign rd_sum2 = {1'b0, rd_raw_q.part[2]} + (PART_W + 1)'(rd_raw_q.carry[1]) +
      (PART_W + 1)'(rd_k1_q);
  // The top part wraps: the shadow holds the 64-bit value modulo 2^64.
  assign rd_sum3 = rd_raw_q.part[3] + PART_W'(rd_raw_q.carry[2]) + PART_W'(rd_k2_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_vld_q <= '0;
    end else begin
      rd_vld_q <= {rd_vld_q[2:0], rd_req_i};
    end
  end

  // The selected shadow is held in rd_raw_q through the resolve stages: one read at a time.
  always_ff @(posedge clk_i) begin
    if (rd_req_i) begin
      rd_raw_q <= shadow_q[rd_idx_i];
    end
    if (rd_vld_q[0]) begin
      rd_p1_q <= rd_sum1[PART_W-1:0];
      rd_k1_q <= rd_sum1[PART_W];
    end
    if (rd_vld_q[1]) begin
      rd_p2_q <= rd_sum2[PART_W-1:0];
      rd_k2_q <= rd_sum2[PART_W];
    end
    if (rd_vld_q[2]) begin
      rd_value_q <= {rd_sum3[PART_W-1:0], rd_p2_q, rd_p1_q, rd_raw_q.part[0]};
    end
  end

  assign rd_valid_o = rd_vld_q[3];
  assign rd_value_o = rd_value_q;
  assign sel_o      = sel_q;
  assign ovf_o      = ovf_q;
  assign ovf_evt_o  = ovf_evt_q;
endmodule : amp_dbg_perf
