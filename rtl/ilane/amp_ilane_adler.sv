// amp_ilane_adler: Adler-32 (RFC 1950) of the bytes of a history load, 16 bytes per cycle.
// clr_i starts a load (sums to zero). Each chunk (valid_i: data_i with n_i bytes, 1 .. 16, the
// bytes at and above n_i ignored) passes three registered stages: the chunk; its byte sum S and
// weighted sum T = sum of i * x_i; W = n * S - T, the sum of (n - i) * x_i. The accumulators
// take a += S and b += n * a + W without reduction (a below 2^23, b below 2^37 for at most
// 32768 bytes). fin_i (after the last chunk): once the stages are empty, (1 + a) mod 65521 and
// (bytes + b) mod 65521 by a bit-serial remainder of 40 cycles, one conditional subtraction
// of 65521 per bit; then done_o (a level, until clr_i) with adler_o = {b, a}.
// Latency: 3 cycles per chunk to the accumulators (one chunk per cycle), 44 cycles from fin_i
// with the stages empty to done_o. No handshake: a chunk is taken in the cycle it is valid.
module amp_ilane_adler
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  // Load control
  input  logic              clr_i,
  input  logic              fin_i,
  // Chunks of the load
  input  logic              valid_i,
  input  logic [LANE_W-1:0] data_i,
  input  logic [  NB_W-1:0] n_i,
  // Result
  output logic              done_o,
  output logic [      31:0] adler_o
);
  localparam int unsigned A_W = 24;  // byte sum of up to 32768 bytes
  localparam int unsigned B_W = 40;  // weighted sum of up to 32768 bytes
  localparam int unsigned S_W = 12;  // byte sum of a chunk
  localparam int unsigned T_W = 15;  // sum of i * x_i over a chunk
  localparam int unsigned W_W = 16;  // sum of (n - i) * x_i over a chunk
  localparam int unsigned R_W = 17;  // shifted remainder, below 2 * 65521
  localparam int unsigned RCNT_W = $clog2(B_W + 1);
  localparam logic [R_W-1:0] MOD_ADLER = R_W'(65521);

  // The accumulators must hold the sums of the largest load.
  if ((2.0 ** A_W) <= (255.0 * IHIST_BYTES) ||
      (2.0 ** B_W) <= (255.0 * IHIST_BYTES * (IHIST_BYTES + 1) / 2)) begin : g_param_check
    $error("amp_ilane_adler: accumulators too narrow for IHIST_BYTES");
  end

  typedef enum logic [1:0] {
    A_SUM,
    A_WAIT,
    A_RED,
    A_DONE
  } adler_state_e;

  adler_state_e                       state_q;
  logic                               v1_q;
  logic                               v2_q;
  logic                               v3_q;
  logic         [LANE_BYTES-1:0][7:0] d1_q;
  logic         [      NB_W-1:0]      n1_q;
  logic         [      NB_W-1:0]      n2_q;
  logic         [      NB_W-1:0]      n3_q;
  logic         [       S_W-1:0]      s1;
  logic         [       T_W-1:0]      t1;
  logic         [       S_W-1:0]      s2_q;
  logic         [       T_W-1:0]      t2_q;
  logic         [       S_W-1:0]      s3_q;
  logic         [       W_W-1:0]      w3_q;
  logic         [       A_W-1:0]      a_q;
  logic         [       B_W-1:0]      b_q;
  logic         [          15:0]      bytes_q;
  logic         [       B_W-1:0]      ra_src_q;
  logic         [       B_W-1:0]      rb_src_q;
  logic         [          15:0]      ra_q;
  logic         [          15:0]      rb_q;
  logic         [    RCNT_W-1:0]      rcnt_q;
  logic         [       R_W-1:0]      ra_shift;
  logic         [       R_W-1:0]      rb_shift;

  // -------------------------------------------------------------------------------------------
  // Chunk stages
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
    end else begin
      v1_q <= valid_i;
      v2_q <= v1_q;
      v3_q <= v2_q;
    end
  end

  // Stage 1: the chunk, bytes at and above n zeroed.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      n1_q <= n_i;
      for (int unsigned i = 0; i < LANE_BYTES; i++) begin
        d1_q[i] <= (NB_W'(i) < n_i) ? data_i[8*i+:8] : 8'h00;
      end
    end
  end

  // Stage 2: byte sum and weighted sum (constant weights: shifts and adds).
  always_comb begin
    s1 = '0;
    t1 = '0;
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      s1 = s1 + S_W'(d1_q[i]);
      t1 = t1 + T_W'(i) * T_W'(d1_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      s2_q <= s1;
      t2_q <= t1;
      n2_q <= n1_q;
    end
  end

  // Stage 3: W = n * S - T, never negative (each byte's weight n - i is at least 1).
  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      s3_q <= s2_q;
      w3_q <= W_W'(W_W'(n2_q) * W_W'(s2_q) - W_W'(t2_q));
      n3_q <= n2_q;
    end
  end

  // Accumulators: every byte of the chunk adds the running a before it once per byte after
  // it, so b takes n times the a before the chunk plus W.
  always_ff @(posedge clk_i) begin
    if (clr_i) begin
      a_q     <= '0;
      b_q     <= '0;
      bytes_q <= '0;
    end else if (v3_q) begin
      a_q     <= a_q + A_W'(s3_q);
      b_q     <= b_q + B_W'(n3_q) * B_W'(a_q) + B_W'(w3_q);
      bytes_q <= bytes_q + 16'(n3_q);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Reduction: remainders of 1 + a and bytes + b by 65521, most significant bit first
  // -------------------------------------------------------------------------------------------
  assign ra_shift = {ra_q, ra_src_q[B_W-1]};
  assign rb_shift = {rb_q, rb_src_q[B_W-1]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q <= A_SUM;
      rcnt_q  <= '0;
    end else begin
      case (state_q)
        A_SUM:   if (fin_i) state_q <= A_WAIT;
        A_WAIT: begin
          // The last chunk reaches the accumulators three cycles after it was taken.
          if (!v1_q && !v2_q && !v3_q && !valid_i) begin
            state_q <= A_RED;
            rcnt_q  <= RCNT_W'(B_W);
          end
        end
        A_RED: begin
          rcnt_q <= rcnt_q - 1'b1;
          if (rcnt_q == RCNT_W'(1)) begin
            state_q <= A_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == A_WAIT) && !v1_q && !v2_q && !v3_q && !valid_i) begin
      ra_src_q <= B_W'(a_q) + B_W'(1);
      rb_src_q <= b_q + B_W'(bytes_q);
      ra_q     <= '0;
      rb_q     <= '0;
    end else if (state_q == A_RED) begin
      ra_src_q <= {ra_src_q[B_W-2:0], 1'b0};
      rb_src_q <= {rb_src_q[B_W-2:0], 1'b0};
      ra_q     <= 16'((ra_shift >= MOD_ADLER) ? (ra_shift - MOD_ADLER) : ra_shift);
      rb_q     <= 16'((rb_shift >= MOD_ADLER) ? (rb_shift - MOD_ADLER) : rb_shift);
    end
  end

  assign done_o  = (state_q == A_DONE);
  assign adler_o = {rb_q, ra_q};
endmodule : amp_ilane_adler
