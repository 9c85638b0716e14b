// amp_ilane_bitrd: bit reader of the inflate lane. A 256-bit buffer of the unread source bits,
// their valid bit count, and the source position of the next bit. Each cycle the decoder
// consumes cons_i = cons_lb_i + cons_late_i bits (0 .. 128, at most the count): cons_lb_i, whole
// bytes, known early from registers; cons_late_i (0 .. 63) late, from the symbol loop, also
// given in two parts for the shift (cons_late1_i + cons_late2_i, the second the latest). One
// 16-byte chunk is appended behind the valid bits when it fits after cons_lb_i. Bits at and above
// the count are zero. The late part takes no wide shift and no add in its cycle: the buffer
// register keeps the late bits of the previous cycle in front (fine_q) and drops them with the
// next cycle's early part, its count (vcnt_q) includes them, and the first HEAD_W bits of the
// window are formed exactly in a register of their own by a narrow late shift (head_q). bb_o is
// the window: head_q, then the buffer from bit fine_q + HEAD_W on (stored-block copy only);
// bcnt_o = vcnt_q - fine_q. end_o: the chunk with last was appended; err_o: the read ended with
// an AXI error (resp_o). pos_o = pos_q + cons_q (registers). Handshake: chunk valid/ready.
// Latency: an appended chunk is visible the next cycle. clr_i empties the reader; ld_i (job
// start) loads the residue bits of a restored context and the stream position of its first bit.
module amp_ilane_bitrd
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               clr_i,
  // Residue of a restored context
  input  logic               ld_i,
  input  logic [       31:0] ld_bits_i,
  input  logic [        5:0] ld_cnt_i,
  input  logic [  POS_W-1:0] ld_pos_i,
  // Chunks
  input  logic               ck_valid_i,
  output logic               ck_ready_o,
  input  logic [ LANE_W-1:0] ck_data_i,
  input  logic [   NB_W-1:0] ck_nbytes_i,
  input  logic               ck_last_i,
  input  logic               ck_err_i,
  input  logic [        1:0] ck_resp_i,
  // Consumption
  input  logic [ CONS_W-1:0] cons_i,
  input  logic [ CONS_W-1:0] cons_lb_i,
  input  logic [ LATE_W-1:0] cons_late_i,
  input  logic [LATE1_W-1:0] cons_late1_i,
  input  logic [LATE2_W-1:0] cons_late2_i,
  // Window
  output logic [ LANE_W-1:0] bb_o,          // first bits of the buffer
  output logic [ BCNT_W-1:0] bcnt_o,
  output logic               end_o,
  output logic               err_o,
  output logic [        1:0] resp_o,
  output logic [  POS_W-1:0] pos_o
);
  localparam int unsigned EXT_W = BB_W + LANE_W;
  // Exact window bits in head_q: every field the decoder reads outside the stored-block copy.
  localparam int unsigned HEAD_W = LOOP_BITS;
  localparam int unsigned HI_W = LANE_W - HEAD_W;
  localparam int unsigned PRE_W = HEAD_W + 2 ** LATE_W - 1;

  logic [  BB_W-1:0] bb_q;
  logic [LATE_W-1:0] fine_q;
  logic [HEAD_W-1:0] head_q;
  logic [BCNT_W-1:0] vcnt_q;
  logic [BCNT_W-1:0] bcnt;
  logic              end_q;
  logic              err_q;
  logic [       1:0] resp_q;
  logic [ POS_W-1:0] pos_q;
  logic [CONS_W-1:0] cons_q;
  logic              append;
  logic [CONS_W-1:0] drop;
  logic [ EXT_W-1:0] ext;
  logic [  BB_W-1:0] ext_shr;
  logic [ PRE_W-1:0] pre;
  logic [ PRE_W-1:0] pre1;
  logic [HEAD_W-1:0] head_d;
  logic [  HI_W-1:0] win_hi;
  logic [BCNT_W-1:0] add_bits;

  // Exact count of the window: the buffer register's count less the late bits in front.
  assign bcnt = vcnt_q - BCNT_W'(fine_q);

  // A chunk fits when, after the consumption known from registers, at most 128 bits remain.
  assign drop = cons_lb_i + CONS_W'(fine_q);
  assign ck_ready_o = ~end_q & ~clr_i & ~ld_i & ((vcnt_q - BCNT_W'(drop)) <= BCNT_W'(LANE_W));
  assign append = ck_valid_i & ck_ready_o;
  assign add_bits = append ? BCNT_W'({ck_nbytes_i, 3'b000}) : '0;

  // Buffer register: vcnt_q = bcnt + fine_q valid bits (at most BB_W: after a cycle it holds
  // bcnt + add_bits - cons_lb_i bits, at most 128 + 128 with an append). The chunk goes behind
  // them; the late bits of the previous cycle and the early part of this one are dropped
  // (registers only), the late part of this cycle stays in front (fine_q next).
  assign ext = EXT_W'(bb_q) | (append ? (EXT_W'(ck_data_i) << vcnt_q) : '0);
  assign ext_shr = BB_W'(ext >> drop);
  // Exact head of the next window: the late shift on PRE_W bits only, by the first part of the
  // late consumption, then by the second (the latest): the first overlaps the selection of
  // the second in the symbol loop. The two parts add up to at most 2 ** LATE_W - 1, so PRE_W
  // bits hold the head.
  assign pre = ext_shr[PRE_W-1:0];
  assign pre1 = pre >> cons_late1_i;
  assign head_d = HEAD_W'(pre1 >> cons_late2_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vcnt_q <= '0;
      end_q  <= 1'b0;
      err_q  <= 1'b0;
      resp_q <= 2'b00;
      pos_q  <= '0;
      cons_q <= '0;
    end else if (clr_i) begin
      vcnt_q <= '0;
      end_q  <= 1'b0;
      err_q  <= 1'b0;
      resp_q <= 2'b00;
      pos_q  <= '0;
      cons_q <= '0;
    end else if (ld_i) begin
      vcnt_q <= BCNT_W'(ld_cnt_i);
      pos_q  <= ld_pos_i;
      cons_q <= '0;
    end else begin
      // The late part of this cycle stays in the count (it is dropped with fine_q next cycle).
      vcnt_q <= vcnt_q + add_bits - BCNT_W'(drop);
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
      bb_q   <= '0;
      head_q <= '0;
      fine_q <= '0;
    end else if (ld_i) begin
      bb_q   <= BB_W'(ld_bits_i);
      head_q <= HEAD_W'(ld_bits_i);
      fine_q <= '0;
    end else begin
      bb_q   <= ext_shr;
      head_q <= head_d;
      fine_q <= cons_late_i;
    end
  end

  // Window: the exact head, then the buffer from the late bits on (a shift by a register).
  assign win_hi = HI_W'((bb_q >> fine_q) >> HEAD_W);
  assign bb_o   = {win_hi, head_q};
  assign bcnt_o = bcnt;
  assign end_o  = end_q;
  assign err_o  = err_q;
  assign resp_o = resp_q;
  assign pos_o  = pos_q + POS_W'(cons_q);
endmodule : amp_ilane_bitrd
