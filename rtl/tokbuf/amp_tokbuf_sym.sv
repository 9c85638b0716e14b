// amp_tokbuf_sym: Deflate symbols of one token (RFC 1951, section 3.2.5) for the histograms.
// Literal b: literal/length symbol b. Match, y = length - 3, x = distance - 1: length symbol
// 257 + y below y = 8, 285 for y = 255, else with n = floor(log2 y) 257 + 4 (n - 1) +
// ((y >> (n - 2)) & 3); distance symbol x below 4, else with n = floor(log2 x) 2 n + x[n-1].
// Also the source bytes the token covers (1, or the match length).
// Combinational, no handshake.
module amp_tokbuf_sym
  import amp_pkg::*;
(
  input  token_t       tok_i,
  output logic   [8:0] ll_sym_o,  // literal/length symbol, 0 .. 285
  output logic   [4:0] d_sym_o,   // distance symbol, 0 .. 29 (0 for a literal)
  output logic   [8:0] bytes_o    // bytes covered, 1 .. 258
);
  logic [ 7:0] y;
  logic [14:0] x;
  logic [ 2:0] y_msb;  // floor(log2 y), for y >= 8
  logic [ 3:0] x_msb;  // floor(log2 x), for x >= 4
  logic [ 4:0] len_idx;  // length symbol - 257
  logic [ 4:0] dist_sym;

  assign y = tok_i.lit_or_len;
  assign x = tok_i.dist_m1;

  always_comb begin
    y_msb = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (y[i]) begin
        y_msb = 3'(i);
      end
    end
    x_msb = '0;
    for (int unsigned i = 0; i < 15; i++) begin
      if (x[i]) begin
        x_msb = 4'(i);
      end
    end
  end

  always_comb begin
    if (y < 8'd8) begin
      len_idx = 5'(y);
    end else if (y == 8'd255) begin
      len_idx = 5'd28;
    end else begin
      len_idx = 5'(({2'b00, y_msb} - 5'd1) << 2) + 5'(2'(y >> (y_msb - 3'd2)));
    end
  end

  always_comb begin
    if (x < 15'd4) begin
      dist_sym = 5'(x);
    end else begin
      dist_sym = 5'({x_msb, 1'b0}) + 5'(1'(x >> (x_msb - 4'd1)));
    end
  end

  assign ll_sym_o = tok_i.is_match ? (9'd257 + 9'(len_idx)) : 9'(y);
  assign d_sym_o  = tok_i.is_match ? dist_sym : '0;
  assign bytes_o  = tok_i.is_match ? (9'(y) + 9'(MIN_MATCH)) : 9'd1;
endmodule : amp_tokbuf_sym
