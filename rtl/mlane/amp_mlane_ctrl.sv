// amp_mlane_ctrl: segment control of the match-search lane.
// Takes one segment command when the lane is idle, computes the lane span (prime + seg_len),
// the prime alignment (pad = positions before P0 in the first 2W-position prime window) and
// the number of prime beats and windows (ceil(prime_len / 2W)), then starts the segment (the
// assembler's counters, an empty hash table) and lets the assembler take beats until the
// segment's last token beat has been taken. Also registers the level and, for level best, the
// nice and good-enough lengths (BEST_NICE, BEST_GOOD) clamped to the decision-length range.
// Handshake: seg.ready is high in the idle state only. Timing: bytes may be taken from the
// third cycle after the command.
module amp_mlane_ctrl
  import amp_pkg::*;
#(
  parameter  int unsigned W  = 8,
  localparam int unsigned PW = $clog2(2 * W)  // offset in a prime window
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Segment command (amp_seg_if.dst fields)
  input  logic              seg_valid_i,
  output logic              seg_ready_o,
  input  seg_cmd_t          seg_cmd_i,
  // Segment parameters and phase
  output logic              start_o,      // one cycle: load the counters, empty the table
  output logic              run_o,        // beats may be taken
  output logic     [  31:0] span_o,
  output logic     [PW-1:0] pad_o,        // positions before P0 in prime window 0 (0 .. 2W-1)
  output logic     [  31:0] nprime_o,     // prime beats (= prime windows)
  output logic              lazy_o,       // lazy evaluation (default and best)
  output logic              best_o,       // level best: chains, two-position lazy
  // Level best lengths: registers in, clamped per segment out (3 .. 31; 31 when not best)
  input  logic     [   8:0] best_nice_i,
  input  logic     [   8:0] best_good_i,
  output logic     [   4:0] nice_o,
  output logic     [   4:0] good_o,
  input  logic              seg_done_i    // the segment's last token beat was taken
);
  typedef enum logic [1:0] {
    S_IDLE,   // waiting for a segment command
    S_SPAN,   // span = prime + seg_len
    S_START,  // load the segment counters
    S_RUN     // segment running
  } state_e;

  state_e          state_q;
  state_e          state_d;
  logic   [  31:0] prime_q;
  logic   [  31:0] len_q;
  logic   [  31:0] span_q;
  logic   [PW-1:0] pad_q;
  logic   [  31:0] nprime_q;
  logic            lazy_q;
  logic            best_q;
  logic   [   8:0] nice_raw_q;
  logic   [   8:0] good_raw_q;
  logic   [   4:0] nice_q;
  logic   [   4:0] good_q;

  assign seg_ready_o = (state_q == S_IDLE);
  assign start_o     = (state_q == S_START);
  assign run_o       = (state_q == S_RUN);
  assign span_o      = span_q;
  assign pad_o       = pad_q;
  assign nprime_o    = nprime_q;
  assign lazy_o      = lazy_q;
  assign best_o      = best_q;
  assign nice_o      = nice_q;
  assign good_o      = good_q;

  // A length register clamped to the decision length's range: below 3 acts as 3, from 31 on
  // (above every compare length) as 31; at fast and default 31 (never reached).
  function automatic logic [4:0] clamp_len(input logic [8:0] v, input logic best);
    logic [4:0] r;
    if (!best || (v >= 9'd31)) begin
      r = 5'd31;
    end else if (v < 9'd3) begin
      r = 5'd3;
    end else begin
      r = v[4:0];
    end
    return r;
  endfunction

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (seg_valid_i) state_d = S_SPAN;
      end
      S_SPAN: begin
        state_d = S_START;
      end
      S_START: begin
        state_d = S_RUN;
      end
      S_RUN: begin
        if (seg_done_i) state_d = S_IDLE;
      end
      default: begin
        state_d = S_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_valid_i && seg_ready_o) begin
      prime_q    <= seg_cmd_i.prime_len;
      len_q      <= seg_cmd_i.seg_len;
      lazy_q     <= (seg_cmd_i.level != LVL_FAST);
      best_q     <= (seg_cmd_i.level == LVL_BEST);
      nice_raw_q <= best_nice_i;
      good_raw_q <= best_good_i;
    end
    if (state_q == S_SPAN) begin
      span_q   <= prime_q + len_q;
      pad_q    <= ~prime_q[PW-1:0] + 1'b1;
      nprime_q <= 32'((33'(prime_q) + 33'(2 * W - 1)) >> (PW));
      nice_q   <= clamp_len(nice_raw_q, best_q);
      good_q   <= clamp_len(good_raw_q, best_q);
    end
  end
endmodule : amp_mlane_ctrl
