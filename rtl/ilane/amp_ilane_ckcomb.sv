// amp_ilane_ckcomb: running checksums of a stream over stateful jobs. From the CRC-32 and
// Adler-32 of the stream so far (a) and of this job's output (b, len_i bytes) it forms those of
// the concatenation, as zlib's crc32_combine and adler32_combine define them:
// crc = a * x^(8 len) mod P xor b, with x^(8 len) the product of the constant powers
// x^(8 * 2^i) of the set bits of len (a constant table), each GF(2) product 8 bits per cycle;
// adler: len mod 65521 by a bit-serial remainder (one conditional subtraction per bit), the
// product with the low half of a bit-serial with a conditional subtraction per bit, then the
// sums with conditional subtractions. No divide or modulo operator on signals.
// Latency: done_o pulses at most 4 * 33 + 2 cycles after start_i; the results hold until the
// next start. No handshake otherwise.
module amp_ilane_ckcomb
  import amp_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             start_i,
  input  logic [     31:0] a_crc_i,
  input  logic [     31:0] a_adler_i,
  input  logic [     31:0] b_crc_i,
  input  logic [     31:0] b_adler_i,
  input  logic [LEN_W-1:0] len_i,
  output logic             done_o,
  output logic [     31:0] crc_o,
  output logic [     31:0] adler_o
);
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [16:0] BASE = 17'd65521;

  // GF(2) product modulo P in the reflected representation (bit 31 is x^0).
  function automatic logic [31:0] multmodp(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] p;
    logic [31:0] bb;
    p  = '0;
    bb = b;
    for (int i = 31; i >= 0; i--) begin
      if (a[i]) begin
        p = p ^ bb;
      end
      bb = bb[0] ? ((bb >> 1) ^ POLY) : (bb >> 1);
    end
    return p;
  endfunction

  // x^(8 * 2^i) mod P for i = 0 .. 31 (elaboration-time constant).
  typedef logic [31:0][31:0] pow_table_t;
  function automatic pow_table_t pow_table();
    pow_table_t t;
    logic [31:0] x;
    x = 32'h4000_0000;  // x^1
    for (int k = 0; k < 3; k++) begin
      x = multmodp(x, x);
    end
    for (int i = 0; i < 32; i++) begin
      t[i] = x;
      x    = multmodp(x, x);
    end
    return t;
  endfunction
  localparam pow_table_t POW8 = pow_table();

  typedef enum logic [1:0] {
    C_IDLE,
    C_POW,
    C_FIN
  } comb_state_e;

  comb_state_e             state_q;
  logic        [      5:0] bit_q;  // bit of len (0 .. 31), 32 for the final product
  logic        [      1:0] step_q;  // four steps of 8 multiplier bits
  logic        [     31:0] acc_q;  // product being formed
  logic        [     31:0] mul_a;  // multiplier (bits taken from 31 down)
  logic        [     31:0] mul_b_q;  // multiplicand times x^k
  logic                    skip;
  logic        [     31:0] pw_q;  // x^(8 len) so far
  logic        [LEN_W-1:0] len_q;
  logic        [     31:0] a_crc_q;
  logic        [     31:0] b_crc_q;
  logic        [     31:0] crc_q;
  logic        [     31:0] acc_d;
  logic        [     31:0] mb_d;
  logic                    mul_last;
  // Adler-32
  logic        [      5:0] abit_q;
  logic        [     16:0] rem_q;
  logic        [     16:0] prod_q;
  logic        [     16:0] sum1_a_q;
  logic                    adone_q;
  logic        [     16:0] rem_d;
  logic        [     16:0] prod_d;
  logic        [     17:0] s1;
  logic        [     18:0] s2;
  logic        [     31:0] adler_q;
  logic        [     15:0] a_adler_hi_q;
  logic        [     31:0] b_adler_q;

  // Eight multiplier bits per cycle; a product starts from pw (step 0) and takes four cycles.
  assign mul_a = (bit_q == 6'd32) ? a_crc_q : POW8[bit_q[4:0]];

  always_comb begin
    acc_d = (step_q == 2'd0) ? 32'h0 : acc_q;
    mb_d  = (step_q == 2'd0) ? pw_q : mul_b_q;
    for (int i = 0; i < 8; i++) begin
      if (mul_a[31-8*int'(step_q)-i]) begin
        acc_d = acc_d ^ mb_d;
      end
      mb_d = mb_d[0] ? ((mb_d >> 1) ^ POLY) : (mb_d >> 1);
    end
  end

  assign mul_last = (step_q == 2'd3);
  assign skip = (bit_q < 6'd32) & ~len_q[bit_q[4:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        C_IDLE: begin
          if (start_i) begin
            state_q <= C_POW;
          end
        end
        C_POW: begin
          if (mul_last && !skip && (bit_q == 6'd32)) begin
            state_q <= C_FIN;
          end
        end
        C_FIN: begin
          if (adone_q) begin
            state_q <= C_IDLE;
            done_o  <= 1'b1;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // bit_q 0 .. 31: pw = pw * x^(8 * 2^bit) when that bit of len is set; 32: a * pw.
  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == C_IDLE)) begin
      bit_q        <= '0;
      step_q       <= '0;
      pw_q         <= 32'h8000_0000;  // x^0
      len_q        <= len_i;
      a_crc_q      <= a_crc_i;
      b_crc_q      <= b_crc_i;
      a_adler_hi_q <= a_adler_i[31:16];
      b_adler_q    <= b_adler_i;
    end else if (state_q == C_POW) begin
      if (skip) begin
        bit_q <= bit_q + 6'd1;
      end else if (mul_last) begin
        step_q <= '0;
        bit_q  <= bit_q + 6'd1;
        pw_q   <= acc_d;
        if (bit_q == 6'd32) begin
          crc_q <= acc_d ^ b_crc_q;
        end
      end else begin
        step_q  <= step_q + 2'd1;
        acc_q   <= acc_d;
        mul_b_q <= mb_d;
      end
    end
  end

  // Adler-32: rem = len mod BASE (bits 31 .. 0), then prod = rem * a.lo mod BASE (rem bits
  // 15 .. 0).
  always_comb begin
    rem_d = {rem_q[15:0], len_q[5'd31-abit_q[4:0]]};
    if (rem_d >= BASE) begin
      rem_d = rem_d - BASE;
    end
    prod_d = {prod_q[15:0], 1'b0};
    if (prod_d >= BASE) begin
      prod_d = prod_d - BASE;
    end
    if (rem_q[5'd15-abit_q[3:0]]) begin
      prod_d = prod_d + sum1_a_q;
      if (prod_d >= BASE) begin
        prod_d = prod_d - BASE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == C_IDLE)) begin
      abit_q   <= '0;
      rem_q    <= '0;
      prod_q   <= '0;
      sum1_a_q <= {1'b0, a_adler_i[15:0]};
      adone_q  <= 1'b0;
    end else if ((state_q != C_IDLE) && !adone_q) begin
      abit_q <= abit_q + 6'd1;
      if (abit_q < 6'd32) begin
        rem_q <= rem_d;
      end else if (abit_q < 6'd48) begin
        // abit_q - 32 selects rem bit 15 .. 0
        prod_q <= prod_d;
      end else begin
        adone_q <= 1'b1;
        adler_q <= {s2[15:0], s1[15:0]};
      end
    end
  end

  // Final sums (from registers): sum1 = a.lo + b.lo - 1, sum2 = prod + a.hi + b.hi - rem, each
  // reduced below BASE by conditional subtractions.
  always_comb begin
    s1 = 18'(sum1_a_q) + 18'(b_adler_q[15:0]) + 18'(BASE) - 18'd1;
    if (s1 >= 18'(BASE)) begin
      s1 = s1 - 18'(BASE);
    end
    if (s1 >= 18'(BASE)) begin
      s1 = s1 - 18'(BASE);
    end
    s2 = 19'(prod_q) + 19'(a_adler_hi_q) + 19'(b_adler_q[31:16]) + 19'(BASE) - 19'(rem_q);
    if (s2 >= 19'({BASE, 1'b0})) begin
      s2 = s2 - 19'({BASE, 1'b0});
    end
    if (s2 >= 19'(BASE)) begin
      s2 = s2 - 19'(BASE);
    end
  end

  assign crc_o   = crc_q;
  assign adler_o = adler_q;
endmodule : amp_ilane_ckcomb
