// amp_enc_code: fixed-Huffman code lookup of one token (RFC 1951, sections 3.2.5 and 3.2.6).
// Literal b: code 0x30 + b (8 bits) below 144, 0x100 + b (9 bits) above. Match, y = length - 3,
// x = distance - 1: length symbol 257 + y below y = 8, 285 for y = 255, else with
// n = floor(log2 y) symbol 257 + 4 (n - 1) + ((y >> (n - 2)) & 3) and n - 2 extra bits; code
// symbol - 256 (7 bits) up to 279, 0xC0 + symbol - 280 (8 bits) above. Distance code x below 4,
// else with n = floor(log2 x) code 2 n + x[n-1] and n - 1 extra bits.
// Codes are returned bit-reversed (the packer fills from the least significant bit; Huffman
// codes go out most significant bit first); every field is zero above its length. The
// literal/length and distance symbols address the dynamic code tables.
// Combinational, no handshake.
module amp_enc_code
  import amp_pkg::*;
(
  input  token_t        tok_i,
  output logic   [ 8:0] lc_rev_o,  // literal/length code, reversed
  output logic   [ 3:0] lc_len_o,  // 7, 8 or 9
  output logic   [ 4:0] le_val_o,  // length extra bits
  output logic   [ 2:0] le_len_o,  // 0 .. 5
  output logic   [ 4:0] dc_rev_o,  // distance code, reversed (zero for a literal)
  output logic   [ 2:0] dc_len_o,  // 5 for a match, 0 for a literal
  output logic   [12:0] de_val_o,  // distance extra bits
  output logic   [ 3:0] de_len_o,  // 0 .. 13
  output logic   [ 8:0] ll_sym_o,  // literal/length symbol, 0 .. 285
  output logic   [ 4:0] d_sym_o    // distance symbol, 0 .. 29 (0 for a literal)
);
  logic [ 7:0] byte_val;
  logic [14:0] dist_m1;
  logic [ 2:0] y_msb;  // floor(log2 y), for y >= 8
  logic [ 3:0] x_msb;  // floor(log2 x), for x >= 4
  logic [ 4:0] len_sym;  // length symbol - 257, 0 .. 28
  logic [ 4:0] dist_code;
  logic [ 8:0] lit_code;
  logic [ 7:0] len_code;
  logic [ 1:0] y_sel;  // the two bits below the leading one of y
  logic        x_sel;  // the bit below the leading one of x
  logic [ 4:0] le_val;
  logic [ 2:0] le_len;
  logic [12:0] de_val;
  logic [ 3:0] de_len;

  assign byte_val = tok_i.lit_or_len;
  assign dist_m1  = tok_i.dist_m1;

  function automatic logic [8:0] reverse9(input logic [8:0] v, input logic [3:0] n);
    logic [8:0] r;
    r = '0;
    for (int unsigned i = 0; i < 9; i++) begin
      if (i < 32'(n)) begin
        r[i] = v[32'(n)-1-i];
      end
    end
    return r;
  endfunction

  // Position of the most significant set bit.
  always_comb begin
    y_msb = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (byte_val[i]) begin
        y_msb = 3'(i);
      end
    end
    x_msb = '0;
    for (int unsigned i = 0; i < 15; i++) begin
      if (dist_m1[i]) begin
        x_msb = 4'(i);
      end
    end
  end

  // Length symbol and extra bits.
  assign y_sel = 2'(byte_val >> (y_msb - 3'd2));

  always_comb begin
    le_val = '0;
    le_len = '0;
    if (byte_val < 8'd8) begin
      len_sym = 5'(byte_val);
    end else if (byte_val == 8'd255) begin
      len_sym = 5'd28;
    end else begin
      len_sym = 5'(({2'b00, y_msb} - 5'd1) << 2) + 5'(y_sel);
      le_len  = y_msb - 3'd2;
      le_val  = 5'(byte_val & ((8'd1 << (y_msb - 3'd2)) - 8'd1));
    end
  end

  // Distance code and extra bits.
  assign x_sel = 1'(dist_m1 >> (x_msb - 4'd1));

  always_comb begin
    de_val = '0;
    de_len = '0;
    if (dist_m1 < 15'd4) begin
      dist_code = 5'(dist_m1);
    end else begin
      dist_code = 5'({x_msb, 1'b0}) + 5'(x_sel);
      de_len    = x_msb - 4'd1;
      de_val    = 13'(dist_m1 & ((15'd1 << (x_msb - 4'd1)) - 15'd1));
    end
  end

  assign ll_sym_o = tok_i.is_match ? (9'd257 + 9'(len_sym)) : 9'(byte_val);
  assign d_sym_o  = tok_i.is_match ? dist_code : '0;

  // Code words, then reversal.
  assign lit_code = (byte_val < 8'd144) ? (9'h030 + 9'(byte_val)) : (9'h100 + 9'(byte_val));
  assign len_code = (len_sym <= 5'd22) ? (8'(len_sym) + 8'd1) : (8'hC0 + 8'(len_sym) - 8'd23);

  always_comb begin
    if (!tok_i.is_match) begin
      lc_len_o = (byte_val < 8'd144) ? 4'd8 : 4'd9;
      lc_rev_o = reverse9(lit_code, lc_len_o);
      dc_rev_o = '0;
      dc_len_o = '0;
      le_val_o = '0;
      le_len_o = '0;
      de_val_o = '0;
      de_len_o = '0;
    end else begin
      lc_len_o = (len_sym <= 5'd22) ? 4'd7 : 4'd8;
      lc_rev_o = reverse9({1'b0, len_code}, lc_len_o);
      dc_rev_o = {dist_code[0], dist_code[1], dist_code[2], dist_code[3], dist_code[4]};
      dc_len_o = 3'd5;
      le_val_o = le_val;
      le_len_o = le_len;
      de_val_o = de_val;
      de_len_o = de_len;
    end
  end
endmodule : amp_enc_code
