// amp_mlane_ctrl: segment control of the match-search lane.
// Takes one segment command when the lane is idle, computes the lane span (prime + seg_len),
// picks the segment's global position base (the previous segment's end, rounded up to W) and
// starts a clearing pass of the hash table first when base + span would pass 2^32 (then
// base = 0); a clearing pass also runs after reset. Then it starts the assembler and lets it
// take beats until the segment's last token beat has been taken.
// Handshake: seg.ready is high in the idle state only. Timing: bytes may be taken from the
// fourth cycle after the command (plus H/B + 1 cycles with a clearing pass).
module amp_mlane_ctrl
  import amp_pkg::*;
#(
  parameter int unsigned W = 8
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // Segment command (amp_seg_if.dst fields)
  input  logic            seg_valid_i,
  output logic            seg_ready_o,
  input  seg_cmd_t        seg_cmd_i,
  // Hash table clearing pass
  output logic            clear_start_o,
  input  logic            clear_busy_i,
  // Segment parameters and phase
  output logic            start_o,        // one cycle: load the segment counters
  output logic            run_o,          // beats may be taken
  output logic     [31:0] span_o,
  output logic     [31:0] prime_o,
  output logic     [31:0] gbase_o,
  output logic            lazy_o,
  input  logic            seg_done_i      // the segment's last token beat was taken
);
  typedef enum logic [2:0] {
    S_INIT,       // after reset: start the clearing pass
    S_INIT_WAIT,  // clearing pass after reset
    S_IDLE,       // waiting for a segment command
    S_SPAN,       // span = prime + seg_len
    S_BASE,       // base and the wrap check
    S_CLEAR,      // clearing pass before the segment
    S_START,      // load the segment counters
    S_RUN         // segment running
  } state_e;

  state_e        state_q;
  state_e        state_d;
  logic   [31:0] prime_q;
  logic   [31:0] len_q;
  logic   [31:0] span_q;
  logic   [31:0] gbase_q;
  logic   [33:0] next_base_q;
  logic          lazy_q;
  logic          wraps;
  logic   [33:0] seg_end;

  assign seg_ready_o = (state_q == S_IDLE);
  assign start_o     = (state_q == S_START);
  assign run_o       = (state_q == S_RUN);
  assign span_o      = span_q;
  assign prime_o     = prime_q;
  assign gbase_o     = gbase_q;
  assign lazy_o      = lazy_q;

  // Positions base .. base + span - 1 must fit in 32 bits.
  assign wraps       = ({1'b0, next_base_q} + 35'(span_q)) > 35'h1_0000_0000;
  assign seg_end     = 34'(gbase_q) + 34'(span_q) + 34'(W - 1);

  always_comb begin
    state_d       = state_q;
    clear_start_o = 1'b0;
    unique case (state_q)
      S_INIT: begin
        clear_start_o = 1'b1;
        state_d       = S_INIT_WAIT;
      end
      S_INIT_WAIT: begin
        if (!clear_busy_i) state_d = S_IDLE;
      end
      S_IDLE: begin
        if (seg_valid_i) state_d = S_SPAN;
      end
      S_SPAN: begin
        state_d = S_BASE;
      end
      S_BASE: begin
        clear_start_o = wraps;
        state_d       = wraps ? S_CLEAR : S_START;
      end
      S_CLEAR: begin
        if (!clear_busy_i) state_d = S_START;
      end
      S_START: begin
        state_d = S_RUN;
      end
      S_RUN: begin
        if (seg_done_i) state_d = S_IDLE;
      end
      default: begin
        state_d = S_INIT;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= S_INIT;
      next_base_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == S_START) begin
        next_base_q <= seg_end & ~34'(W - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_valid_i && seg_ready_o) begin
      prime_q <= seg_cmd_i.prime_len;
      len_q   <= seg_cmd_i.seg_len;
      lazy_q  <= (seg_cmd_i.level != LVL_FAST);
    end
    if (state_q == S_SPAN) begin
      span_q <= prime_q + len_q;
    end
    if (state_q == S_BASE) begin
      gbase_q <= wraps ? '0 : next_base_q[31:0];
    end
  end
endmodule : amp_mlane_ctrl
