// amp_dbg_evt: the registered event bus of the performance counters. Takes the amounts the top
// derives from the interfaces (evt), adds the events that need state here (input starved,
// table wait, inflate input starved, match-length bins summed over lanes, read latency bins)
// and registers the bus once (entry kind << 3 | instance, register map "Performance events");
// only the bits of EVT_USED are registered, the others are zero.
// Latency: an amount of evt or of a side input appears on evt_o one cycle later; match length
// bins two cycles later (per-lane counts registered, then summed); read latency bins as
// amp_dbg_rdlat delivers them, one cycle later.
// Handshakes: none.
module amp_dbg_evt
  import amp_pkg::*;
#(
  parameter  int unsigned                             NUM_CLANES = SRV_NUM_CLANES,
  parameter  int unsigned                             NUM_ILANES = SRV_NUM_ILANES,
  // Bus bits that can be non-zero (amp_dbg); only these are registered
  parameter  logic        [(1 << EVT_SEL_W)-1:0][7:0] EVT_USED   = '1,
  localparam int unsigned                             N_EVT      = 1 << EVT_SEL_W,
  localparam int unsigned                             N_INST     = 1 << EVT_INST_W
) (
  input logic clk_i,
  input logic rst_ni,
  // Amounts derived at the top
  amp_evt_if.dst evt,
  // Compression lanes
  input logic [NUM_CLANES-1:0] clane_start_i,  // segment command taken
  input logic [NUM_CLANES-1:0] clane_in_valid_i,
  input logic [NUM_CLANES-1:0] clane_in_end_i,  // last input beat taken
  input logic [NUM_CLANES-1:0][N_INST-1:0][3:0] clane_len_bin_i,
  input logic [NUM_CLANES-1:0] htb_req_valid_i,
  input logic [NUM_CLANES-1:0] htb_req_take_i,
  input logic [NUM_CLANES-1:0] htb_res_valid_i,
  input logic [NUM_CLANES-1:0] htb_res_take_i,
  // Inflate lanes
  input logic [NUM_ILANES-1:0] ilane_start_i,  // job taken
  input logic [NUM_ILANES-1:0] ilane_end_i,  // done taken
  input logic [NUM_ILANES-1:0] ilane_in_valid_i,
  // Read latency bins (one-cycle pulses)
  input logic [N_INST-1:0] rdlat_bin_i,
  // Registered event bus
  output logic [N_EVT-1:0][7:0] evt_o
);
  localparam int unsigned HTB_CNT_W = 2;  // at most the two ping-pong blocks wait

  if (NUM_CLANES < 1 || NUM_CLANES > N_INST) begin : g_check_clanes
    $error("amp_dbg_evt: NUM_CLANES must be 1 to 8");
  end
  if (NUM_ILANES < 1 || NUM_ILANES > N_INST) begin : g_check_ilanes
    $error("amp_dbg_evt: NUM_ILANES must be 1 to 8");
  end

  function automatic int unsigned evt_idx(input evt_kind_e kind, input int unsigned inst);
    return (int'(kind) << EVT_INST_W) | inst;
  endfunction

  logic [NUM_CLANES-1:0]                     feed_busy_q;
  logic [NUM_ILANES-1:0]                     il_busy_q;
  logic [NUM_CLANES-1:0][HTB_CNT_W-1:0]      htb_wait_q;
  logic [NUM_CLANES-1:0][HTB_CNT_W-1:0]      htb_wait_d;
  logic [NUM_CLANES-1:0][   N_INST-1:0][3:0] len_bin_q;
  logic [    N_INST-1:0][          7:0]      len_sum;
  logic [     N_EVT-1:0][          7:0]      bus_d;
  logic [     N_EVT-1:0][          7:0]      bus_q;

  // -------------------------------------------------------------------------------------------
  // Lane state for the stall events
  // -------------------------------------------------------------------------------------------
  // A segment's input ends with its last beat; a new command is taken only after that.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      feed_busy_q <= '0;
      il_busy_q   <= '0;
      htb_wait_q  <= '0;
    end else begin
      feed_busy_q <= (feed_busy_q | clane_start_i) & ~clane_in_end_i;
      il_busy_q   <= (il_busy_q | ilane_start_i) & ~ilane_end_i;
      htb_wait_q  <= htb_wait_d;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      htb_wait_d[l] = htb_wait_q[l] + HTB_CNT_W'(htb_req_take_i[l]) - HTB_CNT_W'(htb_res_take_i[l]);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Match length bins: per-lane counts registered, then summed over the lanes
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      len_bin_q <= '0;
    end else begin
      len_bin_q <= clane_len_bin_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < N_INST; b++) begin
      len_sum[b] = '0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        len_sum[b] = len_sum[b] + 8'(len_bin_q[l][b]);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Bus: the top's amounts with the kinds computed here put in
  // -------------------------------------------------------------------------------------------
  always_comb begin
    bus_d = evt.inc;
    for (int unsigned i = 0; i < N_INST; i++) begin
      bus_d[evt_idx(EVK_MATCH_LEN_BIN, i)] = len_sum[i];
      bus_d[evt_idx(EVK_RD_LAT_BIN, i)]    = 8'(rdlat_bin_i[i]);
      bus_d[evt_idx(EVK_STALL_FEED, i)]    = '0;
      bus_d[evt_idx(EVK_STALL_HTB, i)]     = '0;
      bus_d[evt_idx(EVK_STALL_IL_IN, i)]   = '0;
    end
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      bus_d[evt_idx(EVK_STALL_FEED, l)] = {7'd0, feed_busy_q[l] & ~clane_in_valid_i[l]};
      bus_d[evt_idx(EVK_STALL_HTB, l)] = {
          7'd0, (htb_req_valid_i[l] | (htb_wait_q[l] != '0)) & ~htb_res_valid_i[l]};
    end
    for (int unsigned l = 0; l < NUM_ILANES; l++) begin
      bus_d[evt_idx(EVK_STALL_IL_IN, l)] = {7'd0, il_busy_q[l] & ~ilane_in_valid_i[l]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_q <= '0;
    end else begin
      bus_q <= bus_d & EVT_USED;
    end
  end

  assign evt_o = bus_q;
endmodule : amp_dbg_evt
