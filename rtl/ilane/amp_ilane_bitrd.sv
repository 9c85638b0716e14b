// amp_ilane_bitrd: bit reader of the inflate lane. A 256-bit buffer whose bit 0 is the next
// unread source bit, its valid bit count, and the source position of bit 0. Each cycle the
// decoder consumes cons_i bits (0 .. 128, at most the count) and one 16-byte chunk is appended
// behind the valid bits when it fits after cons_lb_i, a lower bound of cons_i in whole bytes
// known from registers; cons_i = cons_lb_i + cons_late_i. Bits at and above the count are
// zero. The append is formed from registers (384-bit OR), then shifted right by cons_lb_i; the
// late cons_late_i (0 .. 63, from the symbol loop) drives only the final 6-level shift.
// end_o: the chunk with last was appended (no more bits will come); err_o: the read ended with
// an AXI error (resp_o). pos_o = pos_q + cons_q: the add uses registers only. bb_o is the first
// LANE_W bits of the buffer (the decoder reads no further). Handshake: chunk valid/ready.
// Latency: an appended chunk is visible the next cycle. clr_i empties the reader; ld_i (job
// start) loads the residue bits of a restored context and the stream position of its first bit.
module amp_ilane_bitrd
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              clr_i,
  // Residue of a restored context
  input  logic              ld_i,
  input  logic [      31:0] ld_bits_i,
  input  logic [       5:0] ld_cnt_i,
  input  logic [ POS_W-1:0] ld_pos_i,
  // Chunks
  input  logic              ck_valid_i,
  output logic              ck_ready_o,
  input  logic [LANE_W-1:0] ck_data_i,
  input  logic [  NB_W-1:0] ck_nbytes_i,
  input  logic              ck_last_i,
  input  logic              ck_err_i,
  input  logic [       1:0] ck_resp_i,
  // Consumption
  input  logic [CONS_W-1:0] cons_i,
  input  logic [CONS_W-1:0] cons_lb_i,
  input  logic [LATE_W-1:0] cons_late_i,
  // Window
  output logic [LANE_W-1:0] bb_o,         // first bits of the buffer
  output logic [BCNT_W-1:0] bcnt_o,
  output logic              end_o,
  output logic              err_o,
  output logic [       1:0] resp_o,
  output logic [ POS_W-1:0] pos_o
);
  localparam int unsigned EXT_W = BB_W + LANE_W;

  logic [  BB_W-1:0] bb_q;
  logic [BCNT_W-1:0] bcnt_q;
  logic              end_q;
  logic              err_q;
  logic [       1:0] resp_q;
  logic [ POS_W-1:0] pos_q;
  logic [CONS_W-1:0] cons_q;
  logic              append;
  logic [ EXT_W-1:0] ext;
  logic [ EXT_W-1:0] ext_early;
  logic [  BB_W-1:0] ext_shr;
  logic [BCNT_W-1:0] add_bits;

  // A chunk fits when, after the consumption known from registers, at most 128 bits remain.
  assign ck_ready_o = ~end_q & ~clr_i & ~ld_i & ((bcnt_q - BCNT_W'(cons_lb_i)) <= BCNT_W'(LANE_W));
  assign append = ck_valid_i & ck_ready_o;
  assign add_bits = append ? BCNT_W'({ck_nbytes_i, 3'b000}) : '0;

  // Buffer with the chunk behind the valid bits (registers only), the early shift by the whole
  // bytes of the lower bound (its low three bits are zero), then the late shift.
  assign ext = {{LANE_W{1'b0}}, bb_q} | (append ? (EXT_W'(ck_data_i) << bcnt_q) : '0);
  assign ext_early = ext >> {cons_lb_i[CONS_W-1:3], 3'b000};
  assign ext_shr = BB_W'(ext_early >> cons_late_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bcnt_q <= '0;
      end_q  <= 1'b0;
      err_q  <= 1'b0;
      resp_q <= 2'b00;
      pos_q  <= '0;
      cons_q <= '0;
    end else if (clr_i) begin
      bcnt_q <= '0;
      end_q  <= 1'b0;
      err_q  <= 1'b0;
      resp_q <= 2'b00;
      pos_q  <= '0;
      cons_q <= '0;
    end else if (ld_i) begin
      bcnt_q <= BCNT_W'(ld_cnt_i);
      pos_q  <= ld_pos_i;
      cons_q <= '0;
    end else begin
      // cons_i = cons_lb_i + cons_late_i: the late part is subtracted last.
      bcnt_q <= (bcnt_q + add_bits - BCNT_W'(cons_lb_i)) - BCNT_W'(cons_late_i);
      pos_q  <= pos_q + POS_W'(cons_q);
      cons_q <= cons_i;
      if (append && ck_last_i) begin
        end_q  <= 1'b1;
        err_q  <= ck_err_i;
        resp_q <= ck_resp_i;
      end
    end
  end

  // The buffer is datapath, but the zero bits above the count are relied on: cleared with the
  // control state.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      bb_q <= '0;
    end else if (ld_i) begin
      bb_q <= BB_W'(ld_bits_i);
    end else begin
      bb_q <= ext_shr;
    end
  end

  assign bb_o   = bb_q[LANE_W-1:0];
  assign bcnt_o = bcnt_q;
  assign end_o  = end_q;
  assign err_o  = err_q;
  assign resp_o = resp_q;
  assign pos_o  = pos_q + POS_W'(cons_q);
endmodule : amp_ilane_bitrd
