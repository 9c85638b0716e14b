// amp_ilane_lz4: LZ4 block sequence parser of the inflate lane, selected per job beside the
// Deflate decoder (amp_ilane_dec); it shares the bit reader, the command FIFO, the copy engine
// and the output stage. Parses token, literal-length bytes, literals, offset and match-length
// bytes from the byte-aligned window of amp_ilane_bitrd and pushes literal commands (up to 16
// bytes a cycle), copy commands (lengths of 3 .. 258: a longer match is cut into 256-byte parts
// at the same distance) and one end command. Consumption: the literal run (with the offset
// behind it when present) in whole bytes from registers (cons_lb_o); a token, a length byte or
// an offset late (cons_late2_o, at most 24 bits). A match's copy is held one cycle (pending) and
// pushed beside the next field's parse, where its offset is checked against the bytes produced
// (zero, before the job's first output byte, or past the on-chip history: far history is not
// built). Errors end the job with an end command in stream order; the end record gives the bad
// field's bit offset and the token position of its sequence, or AXI_RD_ERR at offset 0 where the
// source ends at a read error (in any state). Handshake: cmd_valid_o is a push, only while the
// registered FIFO level shows room. Latency: a field is parsed in the cycle its bytes are in the
// window; a copy is pushed one cycle after its last field. Rates: unit page.
module amp_ilane_lz4
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   clr_i,
  input  logic                   start_i,
  // Bit reader window
  input  logic     [ LANE_W-1:0] bb_i,
  input  logic     [ BCNT_W-1:0] bcnt_i,
  input  logic                   end_i,
  input  logic                   err_i,
  input  logic     [        1:0] resp_i,
  input  logic     [  POS_W-1:0] pos_i,
  output logic     [ CONS_W-1:0] cons_o,
  output logic     [ CONS_W-1:0] cons_lb_o,
  output logic     [ LATE_W-1:0] cons_late_o,
  output logic     [LATE1_W-1:0] cons_late1_o,
  output logic     [LATE2_W-1:0] cons_late2_o,
  // Commands to the copy engine
  input  logic     [ CMDL_W-1:0] cmd_level_i,
  output logic                   cmd_valid_o,
  output cmd_t                   cmd_o,
  // End record (valid from the end command on)
  output dec_end_t               end_rec_o
);
  localparam int unsigned NBY_W = BCNT_W - 3;  // bytes in the window, 0 .. 32
  // Literal and match lengths: 24-bit counters (a run of up to 16 MiB - 1 bytes; a longer one
  // ends the job with LZ4_LENGTH).
  localparam int unsigned LN_W = 24;
  localparam logic [LN_W-1:0] LN_MAX = '1;
  localparam logic [8:0] CPY_MAX = 9'd258;  // longest copy command
  localparam logic [8:0] CPY_PART = 9'd256;  // part of a longer match
  localparam logic [3:0] NIB_EXT = 4'hF;  // length nibble followed by length bytes
  localparam int unsigned MINMATCH = 4;
  localparam int unsigned PROD_W = 17;  // bytes produced, saturating at PROD_SAT
  localparam logic [PROD_W-1:0] PROD_SAT = PROD_W'(65536);

  if ((LANE_BYTES != 16) || (LN_W < 16) || (LN_W > 31)) begin : g_param_check
    $error("amp_ilane_lz4: 16-byte lane and 16 .. 31-bit length counters required");
  end

  typedef enum logic [2:0] {
    L_IDLE,
    L_TOK,   // token (with the offset behind it when it has no literals)
    L_LLEN,  // literal-length bytes
    L_LIT,   // literal run (with the offset behind it when present)
    L_OFF,   // offset, or the end of the block after the literals
    L_MLEN,  // match-length bytes
    L_MCPY,  // parts of a match longer than a copy command
    L_END    // end command pushed (or to push); waits for clr_i
  } lz4_state_e;

  // What the end record's offset counts from
  typedef enum logic [1:0] {
    RO_NONE,  // OK: offset 0
    RO_POS,   // a position register plus whole bytes
    RO_ZERO   // offset 0 with an error (read error)
  } rec_ofs_e;

  lz4_state_e              state_q;
  lz4_state_e              state_d;
  logic                    end_pushed_q;
  logic       [ NBY_W-1:0] nb;
  logic                    room;
  logic       [       7:0] byte0;
  logic       [       3:0] tok_lit;
  logic       [       3:0] tok_mat;
  // Sequence being parsed
  logic       [       3:0] mnib_q;
  logic       [  LN_W-1:0] acc_q;  // literal count to come, or match length so far
  logic       [      15:0] moff_q;
  logic       [ POS_W-1:0] mopos_q;  // position of the offset field
  logic       [ POS_W-1:0] tok_pos_q;  // position of the sequence's token
  logic       [ POS_W-1:0] lit_pos_q;  // position of the literal run's first byte
  logic                    lit_first_q;
  logic                    seq_seen_q;
  logic       [PROD_W-1:0] prod_q;
  // Pending copy (pushed the cycle after its last field, or later when the FIFO is full)
  logic                    pend_q;
  logic       [       8:0] pend_len_q;
  logic       [      15:0] pend_off_q;
  logic       [ POS_W-1:0] pend_opos_q;
  logic       [ POS_W-1:0] pend_tok_q;
  // Next values
  logic                    pend_set;
  logic       [       8:0] pend_len_d;
  logic       [      15:0] pend_off_d;
  logic       [ POS_W-1:0] pend_opos_d;
  logic       [ POS_W-1:0] pend_tok_d;
  logic                    pend_push;
  logic                    pend_free;
  logic       [       1:0] pend_bad;
  logic       [       1:0] mcpy_bad;
  logic       [  LN_W-1:0] acc_d;
  logic                    acc_we;
  logic       [      15:0] moff_d;
  logic                    moff_we;
  logic                    tok_we;
  // Literal run step
  logic       [ NBY_W-1:0] lit_n;
  logic                    lit_ends;
  logic                    lit_fuse;
  logic       [      15:0] lit_off;
  // Copy part of L_MCPY
  logic       [       8:0] part_len;
  // Consumption
  logic       [ NBY_W-1:0] cons_by_lb;
  logic       [       4:0] cons_bits_late;  // 0, 8, 16 or 24
  logic       [PROD_W-1:0] prod_add;
  // End record capture
  logic                    rec_set;
  logic                    src_end;  // the verdict is taken at the end of the source
  logic       [       7:0] rec_st_d;
  logic       [       7:0] rec_err_d;
  rec_ofs_e                rec_ofs_d;
  logic       [ POS_W-1:0] rec_base_d;
  logic       [ NBY_W-1:0] rec_k_d;
  logic       [ POS_W-1:0] rec_cons_d;
  logic       [ NBY_W-1:0] rec_ck_d;
  logic       [       7:0] rec_st_q;
  logic       [       7:0] rec_err_q;
  rec_ofs_e                rec_ofs_q;
  logic       [ POS_W-1:0] rec_base_q;
  logic       [ NBY_W-1:0] rec_k_q;
  logic       [ POS_W-1:0] rec_cons_q;
  logic       [ NBY_W-1:0] rec_ck_q;
  logic       [ POS_W-1:0] rec_off_val;
  logic       [ POS_W-1:0] rec_cons_val;
  logic                    unused_bits;  // always zero: whole bytes

  // The lane starts the source at a byte boundary and every field is whole bytes, so the
  // window always holds whole bytes.
  assign nb = bcnt_i[BCNT_W-1:3];
  assign unused_bits = ^bcnt_i[2:0];
  assign room = (cmd_level_i < CMDL_W'(CMD_DEPTH));
  assign byte0 = bb_i[7:0];
  assign tok_lit = byte0[7:4];
  assign tok_mat = byte0[3:0];

  // -------------------------------------------------------------------------------------------
  // Offset checks of a copy, in the specification's order, against the bytes produced before it
  // (all pushed earlier: the copy is the next push). Returns 0 (good), 1 zero offset, 2 before
  // the job's first output byte, 3 past the on-chip history (far history not built).
  // -------------------------------------------------------------------------------------------
  function automatic logic [1:0] off_check(input logic [15:0] off, input logic [PROD_W-1:0] prod);
    if (off == '0) begin
      return 2'd1;
    end else if (PROD_W'(off) > prod) begin
      return 2'd2;
    end else if (32'(off) > 32'(IHIST_BYTES)) begin
      return 2'd3;
    end
    return 2'd0;
  endfunction

  assign pend_bad = off_check(pend_off_q, prod_q);
  assign mcpy_bad = off_check(moff_q, prod_q);
  // The pending copy goes out in any parse state; the parser's own pushes wait for it.
  assign pend_push = pend_q & room;
  assign pend_free = ~pend_q | pend_push;

  // Literal run step, from registers: as many literals as are left, present and fit a command;
  // when the run ends with the offset's two bytes behind it in the window, those too.
  assign lit_n = (acc_q < LN_W'(nb)) ? ((acc_q < LN_W'(LANE_BYTES)) ? NBY_W'(acc_q) :
                                        NBY_W'(LANE_BYTES)) :
      ((nb < NBY_W'(LANE_BYTES)) ? nb : NBY_W'(LANE_BYTES));
  assign lit_ends = (LN_W'(lit_n) == acc_q);
  assign lit_fuse = (acc_q <= LN_W'(LANE_BYTES - 2)) & (LN_W'(nb) >= acc_q + LN_W'(2));
  assign lit_off = 16'(bb_i >> {acc_q[3:0], 3'b000});
  assign part_len = (acc_q > LN_W'(CPY_MAX)) ? CPY_PART : 9'(acc_q);

  // -------------------------------------------------------------------------------------------
  // Parse step
  // -------------------------------------------------------------------------------------------
  always_comb begin
    state_d        = state_q;
    cons_by_lb     = '0;
    cons_bits_late = '0;
    cmd_valid_o    = 1'b0;
    cmd_o          = '0;
    prod_add       = '0;
    pend_set       = 1'b0;
    pend_len_d     = pend_len_q;
    pend_off_d     = pend_off_q;
    pend_opos_d    = pend_opos_q;
    pend_tok_d     = pend_tok_q;
    acc_d          = acc_q;
    acc_we         = 1'b0;
    moff_d         = moff_q;
    moff_we        = 1'b0;
    tok_we         = 1'b0;
    rec_set        = 1'b0;
    src_end        = 1'b0;
    rec_st_d       = ST_DATA_ERR;
    rec_err_d      = ERR_LZ4_TRUNCATED;
    rec_ofs_d      = RO_POS;
    rec_base_d     = pos_i;
    rec_k_d        = '0;
    rec_cons_d     = tok_pos_q;
    rec_ck_d       = '0;
    case (state_q)
      L_IDLE:  ;
      L_TOK: begin
        if (nb == '0) begin
          // The source ends where a token would start: after a match (the last sequence is
          // not literals only), or before any token (an empty source).
          if (end_i) begin
            rec_set    = 1'b1;
            src_end    = 1'b1;
            rec_err_d  = seq_seen_q ? ERR_LZ4_END_RULE : ERR_LZ4_TRUNCATED;
            rec_cons_d = pos_i;
            state_d    = L_END;
          end
        end else if ((tok_lit == '0) && (nb >= NBY_W'(3))) begin
          // No literals: the offset follows the token at once.
          if (tok_mat != NIB_EXT) begin
            if (pend_free) begin
              cons_bits_late = 5'd24;
              tok_we         = 1'b1;
              pend_set       = 1'b1;
              pend_len_d     = 9'(tok_mat) + 9'(MINMATCH);
              pend_off_d     = bb_i[23:8];
              pend_opos_d    = pos_i + POS_W'(8);
              pend_tok_d     = pos_i;
            end
          end else begin
            cons_bits_late = 5'd24;
            tok_we         = 1'b1;
            moff_we        = 1'b1;
            moff_d         = bb_i[23:8];
            acc_we         = 1'b1;
            acc_d          = LN_W'(NIB_EXT) + LN_W'(MINMATCH);
            state_d        = L_MLEN;
          end
        end else begin
          cons_bits_late = 5'd8;
          tok_we         = 1'b1;
          acc_we         = 1'b1;
          acc_d          = LN_W'(tok_lit);
          state_d        = (tok_lit == NIB_EXT) ? L_LLEN : ((tok_lit == '0) ? L_OFF : L_LIT);
        end
      end
      L_LLEN: begin
        if (nb == '0) begin
          if (end_i) begin
            rec_set = 1'b1;
            src_end = 1'b1;
            state_d = L_END;
          end
        end else if (acc_q > LN_MAX - LN_W'(byte0)) begin
          rec_set   = 1'b1;
          rec_err_d = ERR_LZ4_LENGTH;
          state_d   = L_END;
        end else begin
          cons_bits_late = 5'd8;
          acc_we         = 1'b1;
          acc_d          = acc_q + LN_W'(byte0);
          state_d        = (byte0 == 8'hFF) ? L_LLEN : L_LIT;
        end
      end
      L_LIT: begin
        if (nb == '0) begin
          if (end_i) begin
            rec_set    = 1'b1;
            src_end    = 1'b1;
            rec_base_d = lit_first_q ? pos_i : lit_pos_q;
            state_d    = L_END;
          end
        end else if (!pend_q && room) begin
          cmd_valid_o = 1'b1;
          cmd_o.kind  = CMD_LIT;
          cmd_o.n     = NB_W'(lit_n);
          cmd_o.data  = bb_i;
          prod_add    = PROD_W'(lit_n);
          acc_we      = 1'b1;
          acc_d       = acc_q - LN_W'(lit_n);
          cons_by_lb  = lit_n;
          if (lit_ends && lit_fuse) begin
            // The offset is in the window behind the last literal.
            cons_by_lb = lit_n + NBY_W'(2);
            if (mnib_q != NIB_EXT) begin
              pend_set    = 1'b1;
              pend_len_d  = 9'(mnib_q) + 9'(MINMATCH);
              pend_off_d  = lit_off;
              pend_opos_d = pos_i + POS_W'({lit_n, 3'b000});
              pend_tok_d  = tok_pos_q;
              state_d     = L_TOK;
            end else begin
              moff_we = 1'b1;
              moff_d  = lit_off;
              acc_d   = LN_W'(NIB_EXT) + LN_W'(MINMATCH);
              state_d = L_MLEN;
            end
          end else if (lit_ends) begin
            state_d = L_OFF;
          end
        end
      end
      L_OFF: begin
        if (nb == '0) begin
          // The block ends right after the literals: the last sequence has no match.
          if (end_i) begin
            rec_set    = 1'b1;
            src_end    = 1'b1;
            rec_st_d   = ST_OK;
            rec_err_d  = ERR_NONE;
            rec_ofs_d  = RO_NONE;
            rec_cons_d = pos_i;
            state_d    = L_END;
          end
        end else if (nb == NBY_W'(1)) begin
          if (end_i) begin
            rec_set = 1'b1;
            src_end = 1'b1;
            state_d = L_END;
          end
        end else if (mnib_q != NIB_EXT) begin
          if (pend_free) begin
            cons_bits_late = 5'd16;
            pend_set       = 1'b1;
            pend_len_d     = 9'(mnib_q) + 9'(MINMATCH);
            pend_off_d     = bb_i[15:0];
            pend_opos_d    = pos_i;
            pend_tok_d     = tok_pos_q;
            state_d        = L_TOK;
          end
        end else begin
          cons_bits_late = 5'd16;
          moff_we        = 1'b1;
          moff_d         = bb_i[15:0];
          acc_we         = 1'b1;
          acc_d          = LN_W'(NIB_EXT) + LN_W'(MINMATCH);
          state_d        = L_MLEN;
        end
      end
      L_MLEN: begin
        if (nb == '0) begin
          if (end_i) begin
            rec_set = 1'b1;
            src_end = 1'b1;
            state_d = L_END;
          end
        end else if (acc_q > LN_MAX - LN_W'(byte0)) begin
          rec_set   = 1'b1;
          rec_err_d = ERR_LZ4_LENGTH;
          state_d   = L_END;
        end else if (byte0 == 8'hFF) begin
          cons_bits_late = 5'd8;
          acc_we         = 1'b1;
          acc_d          = acc_q + LN_W'(byte0);
        end else if ((acc_q + LN_W'(byte0)) > LN_W'(CPY_MAX)) begin
          cons_bits_late = 5'd8;
          acc_we         = 1'b1;
          acc_d          = acc_q + LN_W'(byte0);
          state_d        = L_MCPY;
        end else if (pend_free) begin
          cons_bits_late = 5'd8;
          pend_set       = 1'b1;
          pend_len_d     = 9'(acc_q + LN_W'(byte0));
          pend_off_d     = moff_q;
          pend_opos_d    = mopos_q;
          pend_tok_d     = tok_pos_q;
          state_d        = L_TOK;
        end
      end
      L_MCPY: begin
        // Parts of 256 bytes while more than a command's 258 are left (at least 3 remain).
        if (!pend_q && room) begin
          if (mcpy_bad != 2'd0) begin
            rec_set    = 1'b1;
            rec_st_d   = (mcpy_bad == 2'd3) ? ST_UNSUPPORTED : ST_DATA_ERR;
            rec_err_d  = (mcpy_bad == 2'd1) ? ERR_LZ4_OFFSET_ZERO : ERR_LZ4_OFFSET_FAR;
            rec_base_d = mopos_q;
            state_d    = L_END;
          end else begin
            cmd_valid_o = 1'b1;
            cmd_o.kind  = CMD_COPY;
            cmd_o.data  = LANE_W'(copy_fields_t'{off: mopos_q, distance: moff_q, len: part_len});
            prod_add    = PROD_W'(part_len);
            acc_we      = 1'b1;
            acc_d       = acc_q - LN_W'(part_len);
            state_d     = (acc_q > LN_W'(CPY_MAX)) ? L_MCPY : L_TOK;
          end
        end
      end
      L_END: begin
        if (!end_pushed_q && !pend_q && room) begin
          cmd_valid_o = 1'b1;
          cmd_o.kind  = CMD_END;
        end
      end
      default: state_d = L_IDLE;
    endcase
    // An end of the source that comes from a read error (the error beat) is the read error, at
    // offset 0 (as for Deflate), in every state: a source cut by the error is never taken as
    // the block's end (after the literals, or after a match) nor as a truncation.
    if (src_end && err_i) begin
      rec_st_d  = ST_AXI_RD_ERR;
      rec_err_d = (resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
      rec_ofs_d = RO_ZERO;
    end
    // The pending copy is the oldest field: it is pushed first, and a bad offset in it ends the
    // job there, whatever the parse of later fields did in this cycle.
    if (pend_push) begin
      cmd_valid_o = 1'b1;
      if (pend_bad != 2'd0) begin
        cmd_o      = '0;
        cmd_o.kind = CMD_END;
        rec_set    = 1'b1;
        rec_st_d   = (pend_bad == 2'd3) ? ST_UNSUPPORTED : ST_DATA_ERR;
        rec_err_d  = (pend_bad == 2'd1) ? ERR_LZ4_OFFSET_ZERO : ERR_LZ4_OFFSET_FAR;
        rec_ofs_d  = RO_POS;
        rec_base_d = pend_opos_q;
        rec_k_d    = '0;
        rec_cons_d = pend_tok_q;
        rec_ck_d   = '0;
        state_d    = L_END;
        pend_set   = 1'b0;
      end else begin
        cmd_o = '0;
        cmd_o.kind = CMD_COPY;
        cmd_o.data = LANE_W'(copy_fields_t
'{off: pend_opos_q, distance: pend_off_q, len: pend_len_q}
        );
        prod_add = PROD_W'(pend_len_q);
      end
    end
  end

  // Consumption: whole bytes, early (the literal run) or late (the other fields), never both.
  assign cons_lb_o = CONS_W'({cons_by_lb, 3'b000});
  assign cons_late2_o = LATE2_W'(cons_bits_late);
  assign cons_late_o = LATE_W'(cons_late2_o);
  assign cons_late1_o = '0;
  assign cons_o = cons_lb_o | CONS_W'(cons_late_o);

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q      <= L_IDLE;
      end_pushed_q <= 1'b0;
      pend_q       <= 1'b0;
      seq_seen_q   <= 1'b0;
      lit_first_q  <= 1'b0;
      prod_q       <= '0;
    end else begin
      state_q <= start_i ? L_TOK : state_d;
      if (cmd_valid_o && (cmd_o.kind == CMD_END)) begin
        end_pushed_q <= 1'b1;
      end
      if (pend_set) begin
        pend_q <= 1'b1;
      end else if (pend_push) begin
        pend_q <= 1'b0;
      end
      if (tok_we) begin
        seq_seen_q <= 1'b1;
      end
      lit_first_q <= (state_d == L_LIT) & (state_q != L_LIT);
      if ((prod_q + prod_add) > PROD_SAT) begin
        prod_q <= PROD_SAT;
      end else begin
        prod_q <= prod_q + prod_add;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_we) begin
      tok_pos_q <= pos_i;
      mnib_q    <= tok_mat;
    end
    if (acc_we) begin
      acc_q <= acc_d;
    end
    if (moff_we) begin
      moff_q <= moff_d;
      mopos_q <= (state_q == L_TOK) ? (pos_i + POS_W'(8)) : (state_q == L_LIT) ?
          (pos_i + POS_W'({lit_n, 3'b000})) : pos_i;
    end
    if (lit_first_q) begin
      lit_pos_q <= pos_i;
    end
    if (pend_set) begin
      pend_len_q  <= pend_len_d;
      pend_off_q  <= pend_off_d;
      pend_opos_q <= pend_opos_d;
      pend_tok_q  <= pend_tok_d;
    end
  end

  // End record: captured at the first end (later fields' verdicts are not taken).
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      rec_st_q  <= ST_OK;
      rec_err_q <= ERR_NONE;
      rec_ofs_q <= RO_NONE;
    end else if (rec_set && (state_q != L_END)) begin
      rec_st_q  <= rec_st_d;
      rec_err_q <= rec_err_d;
      rec_ofs_q <= rec_ofs_d;
    end else if (rec_set && pend_push) begin
      // A pending copy's bad offset precedes a parse error already recorded.
      rec_st_q  <= rec_st_d;
      rec_err_q <= rec_err_d;
      rec_ofs_q <= rec_ofs_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rec_set && (state_q != L_END)) || (rec_set && pend_push)) begin
      rec_base_q <= rec_base_d;
      rec_k_q    <= rec_k_d;
      rec_cons_q <= rec_cons_d;
      rec_ck_q   <= rec_ck_d;
    end
  end

  // Offset and byte count formed from the capture registers (read at the end of the job).
  assign rec_off_val  = rec_base_q + POS_W'({rec_k_q, 3'b000});
  assign rec_cons_val = rec_cons_q + POS_W'({rec_ck_q, 3'b000});

  always_comb begin
    end_rec_o          = '0;
    end_rec_o.status   = rec_st_q;
    end_rec_o.err      = rec_err_q;
    end_rec_o.off      = (rec_ofs_q == RO_POS) ? rec_off_val : '0;
    end_rec_o.consumed = SBYTE_W'(rec_cons_val >> 3);
    end_rec_o.ended    = 1'b1;
  end
endmodule : amp_ilane_lz4
