// amp_mlane_sel: match selector of the match-search lane (stage SEL, the loop).
// Loop state: a start offset into the next window, or the open match (distance, bytes covered
// before the window, first offset still to compare, length-limit offset, history read rows).
// Per window: an open match is compared using the compare registered in the previous window
// (history bytes at its distance, or the short-distance table); it stays open or closes (its
// token is emitted) and the chain of its end offset follows; else the chain of the start
// offset. The chain's exit is the next state; a new open match issues its history read (2W
// bytes at P_{y+1} - d; the 2W stored bytes cover window y+1, so only the second half is
// compared). The compare of window y+2 is made in window y+1 from the RAM data and registered:
// RAM data never feeds a RAM address in the same cycle, and the loop never waits.
// Handshakes: skid buffers on input (records) and output (token groups); the loop advances
// when a record is there and the output skid buffer is ready.
module amp_mlane_sel
  import amp_pkg::*;
#(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HROWS  = HWORDS / 4,
  localparam int unsigned ROW_W  = $clog2(HROWS),
  localparam int unsigned EX_W   = W + 1 + (LW + 1) + 16 + 1 + 9 + 4 + 9 + 2 + 2 * ROW_W + LW,
  localparam int unsigned SREC_W = RB * 8 + 3 + LW + W + W * TOKEN_W + (W - 1) * W + W * EX_W,
  localparam int unsigned GRP_W  = 2 + TOKEN_W + W + W * TOKEN_W
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // Selector records (from T3)
  input  logic                       in_valid_i,
  output logic                       in_ready_o,
  input  logic [SREC_W-1:0]          in_srec_i,
  // History read port
  output logic                       hr_re_o,
  output logic [       1:0]          hr_abank_o,
  output logic [ ROW_W-1:0]          hr_row0_o,
  output logic [ ROW_W-1:0]          hr_row1_o,
  input  logic [       3:0][W*8-1:0] hr_rdata_i,
  // Token groups (to the token output)
  output logic                       grp_valid_o,
  input  logic                       grp_ready_i,
  output logic [ GRP_W-1:0]          grp_o,
  // Window consumed (credit of the assembler)
  output logic                       consume_o
);
  typedef struct packed {
    logic [W-1:0]     mask;
    logic             open;
    logic [LW:0]      off;
    logic [15:0]      d;
    logic             dsmall;
    logic [8:0]       lws;
    logic [3:0]       j0;
    logic [8:0]       cap;
    logic [1:0]       abank;
    logic [ROW_W-1:0] row0;
    logic [ROW_W-1:0] row1;
    logic [LW-1:0]    o;
  } ex_t;

  typedef struct packed {
    logic [RB-1:0][7:0]  bytes;
    logic                last;
    logic                prime_all;
    logic                has_start;
    logic [LW-1:0]       start_off;
    logic [W-1:0]        vpos;
    token_t [W-1:0]      tok;
    logic [W-2:0][W-1:0] eqd;
    ex_t [W-1:0]         ex;
  } srec_t;

  // Token group of one window: the closed match, then the chain tokens in position order.
  typedef struct packed {
    logic           last;       // last window of the segment
    logic           close_v;    // an open match closed in this window
    token_t         close_tok;
    logic [W-1:0]   mask;       // positions whose token is emitted
    token_t [W-1:0] tok;
  } grp_t;

  localparam int unsigned W2_W = $clog2(2 * W);

  initial begin
    if ($bits(srec_t) != SREC_W) $error("amp_mlane_sel: selector record width mismatch");
    if ($bits(grp_t) != GRP_W) $error("amp_mlane_sel: group width mismatch");
  end

  // Input and output skid buffers
  logic                    rec_valid;
  logic                    rec_ready;
  logic  [SREC_W-1:0]      rec_raw;
  srec_t                   rec;
  logic                    out_ready;
  grp_t                    grp;

  // Loop state
  logic                    st_open_q;
  logic  [      LW:0]      st_off_q;
  logic  [      15:0]      m_d_q;
  logic                    m_dsmall_q;
  logic  [       8:0]      m_lws_q;
  logic  [       3:0]      m_j0_q;
  logic  [       8:0]      m_cap_q;
  logic  [    LW-1:0]      m_o_q;
  logic  [       1:0]      rd_abank_q;  // history read of the open match: last issued
  logic  [ ROW_W-1:0]      rd_row0_q;
  logic  [ ROW_W-1:0]      rd_row1_q;
  logic  [       1:0]      dec_abank_q;  // the read whose data is on the RAM output
  logic  [    LW-1:0]      dec_o_q;
  logic  [     W-1:0]      eq_next_q;  // compare of window y+1, made in window y

  logic                    adv;
  logic  [     W-1:0][7:0] hbytes;  // second half (bytes W .. 2W-1) of the last read
  logic  [     W-1:0]      eq_next;
  logic                    covered;
  logic  [      LW:0]      e;
  logic                    ends;
  logic                    use_chain;
  logic  [    LW-1:0]      cidx;
  ex_t                     ex;
  logic                    cont_rd;
  logic                    new_rd;
  logic                    st_open_d;
  logic  [      LW:0]      st_off_d;
  logic  [       1:0]      inc_abank;
  logic  [ ROW_W-1:0]      inc_row0;
  logic  [ ROW_W-1:0]      inc_row1;

  amp_skid_buffer #(
    .WIDTH(SREC_W)
  ) u_in_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_srec_i),
    .out_valid_o(rec_valid),
    .out_ready_i(rec_ready),
    .out_data_o (rec_raw)
  );

  assign rec       = srec_t'(rec_raw);
  assign adv       = rec_valid & out_ready;
  assign rec_ready = adv;
  assign consume_o = adv;

  // -----------------------------------------------------------------------------------------
  // History bytes of the last read: its second half, from words a+1, a+2 shifted by the byte
  // offset (the first half falls in a window that the stored bytes already cover)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    logic [2*W-1:0][7:0] w2;
    for (int unsigned m = 0; m < 2; m++) begin
      w2[m*W+:W] = hr_rdata_i[2'(dec_abank_q+2'(m+1))];
    end
    for (int unsigned k = 0; k < W; k++) begin
      hbytes[k] = w2[W2_W'(k)+W2_W'(dec_o_q)];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Open match: compare of the next window (registered), end offset in this window
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < W; j++) begin
      eq_next[j] = m_dsmall_q ? rec.eqd[LW'(m_d_q[LW-1:0]-1'b1)][j] : (hbytes[j] == rec.bytes[W+j]);
    end
  end

  assign covered = (m_j0_q >= 4'(W));

  // End of the open match in this window: the first offset at or after j0 that mismatches,
  // reaches the length limit or is at or past seg_end; e = W when none does. The limit m_cap_q
  // comes from the bytes left when the match opened; when the byte stream ended early after
  // that, seg_end is nearer, and only the last window's positions (vpos) know it. So the match
  // also ends in the segment's last window, at the latest at its end (a covered window is never
  // the last: the match opened with more than SB bytes left).
  always_comb begin
    e = (LW + 1)'(W);
    for (int k = int'(W) - 1; k >= 0; k--) begin
      if ((4'(k) >= m_j0_q) && (!eq_next_q[k] || (m_cap_q <= 9'(k)) || !rec.vpos[k])) begin
        e = (LW + 1)'(k);
      end
    end
  end

  assign ends = st_open_q & ~covered & ((e < (LW + 1)'(W)) | (m_cap_q <= 9'(W)) | rec.last);

  // -----------------------------------------------------------------------------------------
  // Chain of the window
  // -----------------------------------------------------------------------------------------
  always_comb begin
    use_chain = 1'b0;
    cidx      = '0;
    if (st_open_q) begin
      use_chain = ends & (e < (LW + 1)'(W));
      cidx      = e[LW-1:0];
    end else if (!rec.prime_all && (st_off_q < (LW + 1)'(W))) begin
      use_chain = 1'b1;
      cidx      = rec.has_start ? rec.start_off : st_off_q[LW-1:0];
    end
  end

  assign ex      = rec.ex[cidx];

  // Reads: a continuing match reads the next 2W bytes; a new match reads at its own address.
  assign cont_rd = st_open_q & ~ends;
  assign new_rd  = use_chain & ex.open;

  always_comb begin
    if (rd_abank_q == 2'd3) begin
      inc_abank = 2'd0;
      inc_row0  = rd_row1_q;
      inc_row1  = (rd_row1_q == ROW_W'(HROWS - 1)) ? '0 : rd_row1_q + 1'b1;
    end else begin
      inc_abank = rd_abank_q + 1'b1;
      inc_row0  = rd_row0_q;
      inc_row1  = rd_row1_q;
    end
  end

  always_comb begin
    hr_re_o    = 1'b0;
    hr_abank_o = inc_abank;
    hr_row0_o  = inc_row0;
    hr_row1_o  = inc_row1;
    if (adv && new_rd) begin
      hr_re_o    = 1'b1;
      hr_abank_o = ex.abank;
      hr_row0_o  = ex.row0;
      hr_row1_o  = ex.row1;
    end else if (adv && cont_rd) begin
      hr_re_o = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Token group
  // -----------------------------------------------------------------------------------------
  always_comb begin
    logic [8:0] len;
    len                      = m_lws_q + 9'(e);
    grp.last                 = rec.last;
    grp.close_v              = ends;
    grp.close_tok.is_match   = 1'b1;
    grp.close_tok.lit_or_len = 8'(len - 9'd3);
    grp.close_tok.dist_m1    = 15'(m_d_q - 16'd1);
    grp.mask                 = use_chain ? ex.mask : '0;
    grp.tok                  = rec.tok;
  end

  amp_skid_buffer #(
    .WIDTH(GRP_W)
  ) u_out_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (adv),
    .in_ready_o (out_ready),
    .in_data_i  (grp),
    .out_valid_o(grp_valid_o),
    .out_ready_i(grp_ready_i),
    .out_data_o (grp_o)
  );

  // -----------------------------------------------------------------------------------------
  // Loop state
  // -----------------------------------------------------------------------------------------
  // Next loop state: the continuing match, the chain's exit, a skipped window or the start of
  // a window after a prime window or a match that ended at the window end.
  always_comb begin
    st_open_d = 1'b0;
    st_off_d  = '0;
    if (rec.last) begin
      st_open_d = 1'b0;
    end else if (st_open_q && !ends) begin
      st_open_d = 1'b1;
    end else if (use_chain) begin
      st_open_d = ex.open;
      st_off_d  = ex.open ? '0 : ex.off;
    end else if (!st_open_q && !rec.prime_all && (st_off_q >= (LW + 1)'(W))) begin
      st_off_d = st_off_q - (LW + 1)'(W);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_open_q <= 1'b0;
      st_off_q  <= '0;
    end else if (adv) begin
      st_open_q <= st_open_d;
      st_off_q  <= st_off_d;
    end
  end

  // Open-match fields (datapath).
  always_ff @(posedge clk_i) begin
    if (adv) begin
      if (st_open_q && !ends) begin
        m_lws_q <= m_lws_q + 9'(W);
        m_j0_q  <= covered ? m_j0_q - 4'(W) : '0;
        m_cap_q <= m_cap_q - 9'(W);
      end else if (use_chain && ex.open) begin
        m_d_q      <= ex.d;
        m_dsmall_q <= ex.dsmall;
        m_lws_q    <= ex.lws;
        m_j0_q     <= ex.j0;
        m_cap_q    <= ex.cap;
        m_o_q      <= ex.o;
      end
    end
  end

  // History read rows of the open match and the decode of the RAM output.
  always_ff @(posedge clk_i) begin
    if (adv) begin
      if (new_rd) begin
        rd_abank_q  <= ex.abank;
        rd_row0_q   <= ex.row0;
        rd_row1_q   <= ex.row1;
        dec_abank_q <= ex.abank;
        dec_o_q     <= ex.o;
      end else if (cont_rd) begin
        rd_abank_q  <= inc_abank;
        rd_row0_q   <= inc_row0;
        rd_row1_q   <= inc_row1;
        dec_abank_q <= inc_abank;
        dec_o_q     <= m_o_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      eq_next_q <= eq_next;
    end
  end
endmodule : amp_mlane_sel
