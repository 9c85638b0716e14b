// amp_ilane_bitrd: bit reader of the inflate lane. A 256-bit buffer of the unread source bits,
// their exact count (bcnt_o, a register), and the source position of the next bit. Each cycle
// the decoder consumes cons_i = cons_lb_i + cons_late_i bits (at most the count): cons_lb_i,
// whole bytes (stored-block copy), early; cons_late_i (0 .. 63) late, from the symbol loop, also
// in two parts for the shift (cons_late1_i + cons_late2_i, the second the latest). One 16-byte
// chunk is appended behind the valid bits when it fits after cons_lb_i. The late part takes no
// wide shift: the buffer register keeps it in front (fine_q) and drops it the next cycle by a
// shift from that register; the first HEAD_W bits of the window are formed exactly in head_q by
// a narrow late shift. bb_o: head_q, then the buffer from bit fine_q + HEAD_W on. The
// bits-present decisions of the decoder come from registers: bcnt_q and the flags ge_loop_o
// (bcnt >= LOOP_BITS) and ge_step_o (bcnt >= STEP_BITS), formed in the cycle before from the
// next count, whose late part enters only a 6-bit compare per flag. end_o: the chunk with last
// was appended; err_o / resp_o: the read ended with an AXI error. pos_o = pos_q + cons_q.
// Handshake: chunk valid/ready. Latency: an appended chunk is visible the next cycle. clr_i
// empties the reader; ld_i (job start) loads the residue bits of a restored context and the
// stream position of its first bit.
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
  output logic [ BCNT_W-1:0] bcnt_o,        // exact count of the window (a register)
  output logic               ge_loop_o,     // bcnt_o >= LOOP_BITS (a register)
  output logic               ge_step_o,     // bcnt_o >= STEP_BITS (a register)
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
  // A count less a threshold, with its borrow bit.
  localparam int unsigned DIFF_W = BCNT_W + 1;

  if ((STEP_BITS > LOOP_BITS) || (LOOP_BITS >= BB_W) || (HEAD_W > LANE_W)) begin : g_param_check
    $error("amp_ilane_bitrd: STEP_BITS <= LOOP_BITS < BB_W and LOOP_BITS <= LANE_W required");
  end

  logic [  BB_W-1:0] bb_q;
  logic [LATE_W-1:0] fine_q;
  logic [HEAD_W-1:0] head_q;
  logic [BCNT_W-1:0] bcnt_q;
  logic              ge_loop_q;
  logic              ge_step_q;
  logic              end_q;
  logic              err_q;
  logic [       1:0] resp_q;
  logic [ POS_W-1:0] pos_q;
  logic [CONS_W-1:0] cons_q;
  logic              append;
  logic [  BB_W-1:0] bb_fine;
  logic [CONS_W-1:0] drop_lb;
  logic [ EXT_W-1:0] ext;
  logic [  BB_W-1:0] ext_shr;
  logic [ PRE_W-1:0] pre;
  logic [ PRE_W-1:0] pre1;
  logic [HEAD_W-1:0] head_late;
  logic [HEAD_W-1:0] head_d;
  logic [  HI_W-1:0] win_hi;
  logic [BCNT_W-1:0] add_bits;
  logic [BCNT_W-1:0] vcnt_d;
  logic [BCNT_W-1:0] bcnt_d;

  // The buffer register holds bcnt_q + fine_q valid bits (at most BB_W); the bits above them are
  // zero. The late bits of the previous cycle are dropped first, by a shift whose amount is a
  // register (fine_q), so bb_fine holds the bcnt_q bits of the window.
  assign bb_fine = bb_q >> fine_q;

  // A chunk fits when, after the early consumption, at most 128 bits remain: bcnt_q - cons_lb_i
  // (cons_lb_i is at most bcnt_q). Registers and the stored-block step only.
  assign ck_ready_o = ~end_q & ~clr_i & ~ld_i & ((bcnt_q - BCNT_W'(cons_lb_i)) <= BCNT_W'(LANE_W));
  assign append = ck_valid_i & ck_ready_o;
  assign add_bits = append ? BCNT_W'({ck_nbytes_i, 3'b000}) : '0;

  // Next buffer: the chunk behind the window's bits (a shift by the register bcnt_q), then the
  // early part dropped in whole bytes (the stored-block step; its low three bits are zero). The
  // late part of this cycle stays in front (fine_q next). At most 128 + 128 bits remain.
  assign drop_lb = {cons_lb_i[CONS_W-1:3], 3'b000};
  assign ext = EXT_W'(bb_fine) | (append ? (EXT_W'(ck_data_i) << bcnt_q) : '0);
  assign ext_shr = BB_W'(ext >> drop_lb);
  // Exact head of the next window. The early and the late part are never both non-zero (the
  // stored-block copy has no late part, every other step no early part): with an early part the
  // head is the early-shifted buffer's first bits; else the late shift on PRE_W bits of the
  // buffer before the early shift (equal to it when the early part is 0), so the late selects
  // follow no wide shift: by the first part of the late consumption, then by the second (the
  // latest); the first overlaps the selection of the second in the symbol loop. The two parts
  // add up to at most 2 ** LATE_W - 1, so PRE_W bits hold the head.
  assign pre = ext[PRE_W-1:0];
  assign pre1 = pre >> cons_late1_i;
  assign head_late = HEAD_W'(pre1 >> cons_late2_i);
  assign head_d = (cons_lb_i != '0) ? ext_shr[HEAD_W-1:0] : head_late;

  // Counts of the next cycle. vcnt_d, the buffer register's count, is early (registers, the
  // append and the stored-block step); the exact count subtracts the late part. Each flag
  // compares vcnt_d less its threshold (early) with the late part: bcnt_d >= n exactly when
  // vcnt_d - n >= cons_late_i, a 6-bit compare once the borrow and the high bits are known.
  assign vcnt_d = bcnt_q + add_bits - BCNT_W'(cons_lb_i);
  assign bcnt_d = vcnt_d - BCNT_W'(cons_late_i);

  function automatic logic ge_late(input logic [BCNT_W-1:0] cnt, input logic [DIFF_W-1:0] n,
                                   input logic [LATE_W-1:0] late);
    logic [DIFF_W-1:0] diff;
    diff = {1'b0, cnt} - n;
    return ~diff[DIFF_W-1] & ((diff[DIFF_W-2:LATE_W] != '0) | (diff[LATE_W-1:0] >= late));
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bcnt_q    <= '0;
      ge_loop_q <= 1'b0;
      ge_step_q <= 1'b0;
      end_q     <= 1'b0;
      err_q     <= 1'b0;
      resp_q    <= 2'b00;
      pos_q     <= '0;
      cons_q    <= '0;
    end else if (clr_i) begin
      bcnt_q    <= '0;
      ge_loop_q <= 1'b0;
      ge_step_q <= 1'b0;
      end_q     <= 1'b0;
      err_q     <= 1'b0;
      resp_q    <= 2'b00;
      pos_q     <= '0;
      cons_q    <= '0;
    end else if (ld_i) begin
      bcnt_q    <= BCNT_W'(ld_cnt_i);
      ge_loop_q <= (BCNT_W'(ld_cnt_i) >= BCNT_W'(LOOP_BITS));
      ge_step_q <= (BCNT_W'(ld_cnt_i) >= BCNT_W'(STEP_BITS));
      pos_q     <= ld_pos_i;
      cons_q    <= '0;
    end else begin
      bcnt_q    <= bcnt_d;
      ge_loop_q <= ge_late(vcnt_d, DIFF_W'(LOOP_BITS), cons_late_i);
      ge_step_q <= ge_late(vcnt_d, DIFF_W'(STEP_BITS), cons_late_i);
      pos_q     <= pos_q + POS_W'(cons_q);
      cons_q    <= cons_i;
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

  // Window: the exact head, then the buffer from the late bits on.
  assign win_hi    = HI_W'(bb_fine >> HEAD_W);
  assign bb_o      = {win_hi, head_q};
  assign bcnt_o    = bcnt_q;
  assign ge_loop_o = ge_loop_q;
  assign ge_step_o = ge_step_q;
  assign end_o     = end_q;
  assign err_o     = err_q;
  assign resp_o    = resp_q;
  assign pos_o     = pos_q + POS_W'(cons_q);
endmodule : amp_ilane_bitrd
