// amp_ilane_fill: first-level table fill of the inflate lane. A code source gives one
// (table, symbol, code length, code) per step; the expander writes the symbol's entry at every
// first-level index whose low bits are the bit-reversed code (2^(root - length) writes, one per
// cycle, no bubble between symbols). The source of this release is the fixed code (RFC 1951,
// section 3.2.6): 288 literal/length and 32 distance symbols, 576 writes, started after reset
// while the tables do not hold it; fix_valid_o then stays high. Codes longer than the first
// level (second-level links) come with dynamic tables and are not produced here.
// No handshake: the writes go to amp_ilane_lut's write port, which has no other user.
module amp_ilane_fill
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Table writes
  output logic                 we_o,
  output tbl_e                 wtbl_o,
  output logic     [L2_AW-1:0] waddr_o,
  output lut_ent_t             wdata_o,
  // The tables hold the fixed code
  output logic                 fix_valid_o
);
  localparam int unsigned NLIT = 288;
  localparam int unsigned NDIST = 32;
  localparam int unsigned SYM_W = 9;
  localparam int unsigned J_W = 9;

  typedef enum logic [1:0] {
    F_IDLE,
    F_RUN,
    F_DONE
  } fill_state_e;

  // Length and distance bases and extra bits (RFC 1951, section 3.2.5).
  localparam logic [28:0][8:0] LEN_BASE = {
    9'd258,
    9'd227,
    9'd195,
    9'd163,
    9'd131,
    9'd115,
    9'd99,
    9'd83,
    9'd67,
    9'd59,
    9'd51,
    9'd43,
    9'd35,
    9'd31,
    9'd27,
    9'd23,
    9'd19,
    9'd17,
    9'd15,
    9'd13,
    9'd11,
    9'd10,
    9'd9,
    9'd8,
    9'd7,
    9'd6,
    9'd5,
    9'd4,
    9'd3
  };
  localparam logic [28:0][3:0] LEN_XB = {
    4'd0,
    4'd5,
    4'd5,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd4,
    4'd4,
    4'd3,
    4'd3,
    4'd3,
    4'd3,
    4'd2,
    4'd2,
    4'd2,
    4'd2,
    4'd1,
    4'd1,
    4'd1,
    4'd1,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0
  };
  localparam logic [29:0][14:0] DIST_BASE = {
    15'd24577,
    15'd16385,
    15'd12289,
    15'd8193,
    15'd6145,
    15'd4097,
    15'd3073,
    15'd2049,
    15'd1537,
    15'd1025,
    15'd769,
    15'd513,
    15'd385,
    15'd257,
    15'd193,
    15'd129,
    15'd97,
    15'd65,
    15'd49,
    15'd33,
    15'd25,
    15'd17,
    15'd13,
    15'd9,
    15'd7,
    15'd5,
    15'd4,
    15'd3,
    15'd2,
    15'd1
  };
  localparam logic [29:0][3:0] DIST_XB = {
    4'd13,
    4'd13,
    4'd12,
    4'd12,
    4'd11,
    4'd11,
    4'd10,
    4'd10,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd3,
    4'd2,
    4'd2,
    4'd1,
    4'd1,
    4'd0,
    4'd0,
    4'd0,
    4'd0
  };

  fill_state_e             state_q;
  logic                    dist_q;  // 0: literal/length symbols, 1: distance symbols
  logic        [SYM_W-1:0] sym_q;
  logic        [  J_W-1:0] j_q;
  logic        [      3:0] len;
  logic        [      8:0] code;
  logic        [      8:0] rev;
  logic        [  J_W-1:0] j_last;
  logic        [      3:0] root;
  lut_ent_t                ent;
  logic                    sym_last;
  logic                    step_last;

  // Fixed code of the current symbol
  always_comb begin
    len  = 4'd5;
    code = 9'(sym_q);
    if (!dist_q) begin
      if (sym_q < 9'd144) begin
        len  = 4'd8;
        code = 9'h030 + sym_q;
      end else if (sym_q < 9'd256) begin
        len  = 4'd9;
        code = 9'h190 + (sym_q - 9'd144);
      end else if (sym_q < 9'd280) begin
        len  = 4'd7;
        code = sym_q - 9'd256;
      end else begin
        len  = 4'd8;
        code = 9'h0C0 + (sym_q - 9'd280);
      end
    end
  end

  // Entry of the current symbol
  always_comb begin
    ent      = '0;
    ent.cl   = len;
    ent.kind = ENT_BAD;
    if (!dist_q) begin
      if (sym_q < 9'd256) begin
        ent.kind = ENT_LIT;
        ent.val  = 15'(sym_q);
      end else if (sym_q == 9'd256) begin
        ent.kind = ENT_EOB;
      end else if (sym_q < 9'd286) begin
        ent.kind = ENT_LEN;
        ent.val  = 15'(LEN_BASE[sym_q-9'd257]);
        ent.xb   = LEN_XB[sym_q-9'd257];
      end
    end else if (sym_q < 9'd30) begin
      ent.kind = ENT_DIST;
      ent.val  = DIST_BASE[sym_q[4:0]];
      ent.xb   = DIST_XB[sym_q[4:0]];
    end
  end

  // Bit-reversed code in the low len bits
  always_comb begin
    rev = '0;
    for (int unsigned i = 0; i < 9; i++) begin
      if (4'(i) < len) begin
        rev[i] = code[len-4'(i)-4'd1];
      end
    end
  end

  assign root = dist_q ? 4'(D1_BITS) : 4'(LL1_BITS);
  assign j_last = J_W'((1 << (root - len)) - 1);
  assign sym_last = dist_q ? (sym_q == SYM_W'(NDIST - 1)) : (sym_q == SYM_W'(NLIT - 1));
  assign step_last = (j_q == j_last);

  assign we_o = (state_q == F_RUN);
  assign wtbl_o = dist_q ? TBL_D1 : TBL_LL1;
  assign waddr_o = L2_AW'(rev) | (L2_AW'(j_q) << len);
  assign wdata_o = ent;
  assign fix_valid_o = (state_q == F_DONE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      dist_q  <= 1'b0;
      sym_q   <= '0;
      j_q     <= '0;
    end else begin
      case (state_q)
        F_IDLE: begin
          state_q <= F_RUN;
          dist_q  <= 1'b0;
          sym_q   <= '0;
          j_q     <= '0;
        end
        F_RUN: begin
          if (!step_last) begin
            j_q <= j_q + 1'b1;
          end else begin
            j_q <= '0;
            if (!sym_last) begin
              sym_q <= sym_q + 1'b1;
            end else if (!dist_q) begin
              dist_q <= 1'b1;
              sym_q  <= '0;
            end else begin
              state_q <= F_DONE;
            end
          end
        end
        default: state_q <= F_DONE;
      endcase
    end
  end
endmodule : amp_ilane_fill
