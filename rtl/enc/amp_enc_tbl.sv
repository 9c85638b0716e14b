// amp_enc_tbl: table-builder results of one encoder (amp_htb_if, modport enc).
// res beats push the block type into a two-entry queue (bt_*). A dynamic block's 316 tbl beats
// are written, code reversed, into the loader's half of N_TOK copies of the literal/length and
// distance code RAMs (amp_ram_1r1w, address {symbol, half}); its hdr beats are repacked into
// 64-bit words of a header RAM (address {half, word}). The table of a half counts as loaded
// after its last header word is written; the sequencer takes it at a dynamic block's start
// (tbl_take_i) and frees it at the block's end (tbl_free_i); at most two halves are allocated.
// Credit: res_ready is high only while the loader waits for a result, the type queue has room and
// a half is free; a dynamic res beat reserves that half, so tbl and hdr beats are never stalled.
// Lookups: lk_re_i reads one literal/length and one distance entry per slot, data the next cycle
// (held until the next read); hdr_re_i reads a header word of the half in use likewise.
// Debug reads (amp_dbgrd_if, target CODE): symbol i of the last dynamic block started, read
// through the lookup port of copy 0, only while dbg_ok_i (the encoder stopped and no lookup
// data in use); answered the next cycle, rsp_err for i > 315, when not dbg_ok_i, or when that
// table's half has since been reserved for a later table.
// Handshakes: res, tbl and hdr valid/ready. Latency: a table is loaded 3 cycles after hdr_last.
module amp_enc_tbl
  import amp_pkg::*;
#(
  parameter int unsigned N_TOK = SRV_CLANE_BYTES,
  localparam int unsigned ENT_W = MAX_CODE_LEN + 4,  // reversed code, length
  localparam int unsigned HWORD_W = 6,  // header word index, 0 .. 35
  localparam int unsigned HBITS_W = 7  // bits of the last header word, 1 .. 64
) (
  input logic clk_i,
  input logic rst_ni,
  // Builder results of this lane
  amp_htb_if.enc htb,
  // Block types in block order
  output logic bt_valid_o,
  output logic [1:0] bt_type_o,
  input logic bt_pop_i,
  // Table halves: one loaded table available, take it, free the half in use
  output logic tbl_avail_o,
  input logic tbl_take_i,
  input logic tbl_free_i,
  output logic use_half_o,
  // Half in use: header size and end-of-block code
  output logic [HWORD_W-1:0] hdr_words_o,
  output logic [HBITS_W-1:0] hdr_lastbits_o,
  output logic [MAX_CODE_LEN-1:0] eob_code_o,  // reversed, zero above its length
  output logic [3:0] eob_len_o,
  // Header word reads of the half in use
  input logic hdr_re_i,
  input logic [HWORD_W-1:0] hdr_word_i,
  output logic [63:0] hdr_rdata_o,
  // Code lookups, one literal/length and one distance entry per slot
  input logic lk_re_i,
  input logic lk_half_i,
  input logic [N_TOK-1:0][8:0] lk_ll_i,
  input logic [N_TOK-1:0][4:0] lk_d_i,
  output logic [N_TOK-1:0][ENT_W-1:0] lk_ll_o,
  output logic [N_TOK-1:0][ENT_W-1:0] lk_d_o,
  // Debug reads of the code table (served only while dbg_ok_i)
  input logic dbg_ok_i,
  amp_dbgrd_if.unit dbg
);
  typedef enum logic [2:0] {
    L_RES   = 3'd0,  // waits for a res beat
    L_TBL   = 3'd2,  // takes tbl beats up to symbol 315
    L_HDR   = 3'd3,  // takes hdr beats up to hdr_last
    L_FLUSH = 3'd4   // writes the last header word
  } ld_state_e;

  localparam int unsigned LL_DEPTH = 2 * LITLEN_SYMS;
  localparam int unsigned D_DEPTH = 2 * DIST_SYMS;
  localparam int unsigned HDR_DEPTH = 128;
  localparam int unsigned HACC_W = 96;  // repacking accumulator
  localparam int unsigned HCNT_W = 7;  // bits held, 0 .. 95
  localparam int unsigned EOB_SYM = 256;
  localparam int unsigned LAST_SYM = HTB_SYMS - 1;

  ld_state_e                        ld_state_q;
  ld_state_e                        ld_state_d;
  logic                             ld_half_q;
  logic                             use_half_q;
  logic      [                 1:0] alloc_cnt_q;  // halves loading, loaded or in use
  logic      [                 1:0] loaded_cnt_q;  // loaded halves not yet taken
  logic                             res_fire;
  logic                             tbl_fire;
  logic                             hdr_fire;
  logic                             bt_push_ready;
  logic      [                 1:0] bt_level;
  logic                             loaded;
  logic                             res_half;
  // Table write stage
  logic                             t1_valid_q;
  logic      [       HTB_IDX_W-1:0] t1_sym_q;
  logic      [    MAX_CODE_LEN-1:0] t1_rev_q;
  logic      [                 3:0] t1_len_q;
  logic      [    MAX_CODE_LEN-1:0] tbl_rev;
  logic                             ll_we;
  logic                             d_we;
  logic      [           ENT_W-1:0] t1_ent;
  logic      [$clog2(LL_DEPTH)-1:0] ll_waddr;
  logic      [ $clog2(D_DEPTH)-1:0] d_waddr;
  logic      [    MAX_CODE_LEN-1:0] eob_code_q                                               [2];
  logic      [                 3:0] eob_len_q                                                [2];
  // Header repacking
  logic                             h1_valid_q;
  logic      [       HTB_HDR_W-1:0] h1_bits_q;
  logic      [                 5:0] h1_nbits_q;
  logic                             h1_last_q;
  logic      [          HACC_W-1:0] hacc_q;
  logic      [          HCNT_W-1:0] hcnt_q;
  logic      [         HWORD_W-1:0] hidx_q;
  logic      [          HACC_W-1:0] hacc_sum;
  logic      [          HCNT_W-1:0] hcnt_sum;
  logic                             hword_full;
  logic                             fl_pend_q;  // the last beat is in; the flush writes next
  logic                             hdr_we;
  logic      [                63:0] hdr_wdata;
  logic      [         HWORD_W-1:0] hdr_wword;
  logic      [         HWORD_W-1:0] hdr_words_q                                              [2];
  logic      [         HBITS_W-1:0] hdr_lastbits_q                                           [2];

  // Parameter checks
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_enc_tbl: N_TOK must be 4 or 8");
  end
  if ((HTB_HDR_W != 32) || (MAX_CODE_LEN != 15)) begin : g_check_widths
    $error("amp_enc_tbl: header beats of 32 bits and codes of 15 bits are assumed");
  end

  // ---------------------------------------------------------------------------------------------
  // Loader state
  // ---------------------------------------------------------------------------------------------
  // Table credit (table builder page): the token buffer keeps at most two of the lane's blocks
  // between request and release, so a result always finds a free half and type entry here. A
  // res beat is also taken while the previous table's last header word is written (L_FLUSH), so
  // the builder never waits on this port.
  assign htb.res_ready = ((ld_state_q == L_RES) || (ld_state_q == L_FLUSH)) && bt_push_ready &&
      (alloc_cnt_q != 2'd2);
  assign htb.tbl_ready = (ld_state_q == L_TBL);
  assign htb.hdr_ready = (ld_state_q == L_HDR);
  assign res_fire = htb.res_valid && htb.res_ready;
  assign tbl_fire = htb.tbl_valid && htb.tbl_ready;
  assign hdr_fire = htb.hdr_valid && htb.hdr_ready;
  // fl_pend_q is set only by the last header beat, so it is in L_FLUSH or in the cycle after a
  // res beat taken in L_FLUSH.
  assign loaded = fl_pend_q;
  // Half a dynamic res beat reserves: the loading half flips when its table is loaded.
  assign res_half = (ld_state_q == L_FLUSH) ? !ld_half_q : ld_half_q;

  always_comb begin
    ld_state_d = ld_state_q;
    unique case (ld_state_q)
      L_RES: begin
        if (res_fire && (htb.res_btype == BT_DYNAMIC)) begin
          ld_state_d = L_TBL;
        end
      end
      L_TBL: begin
        if (tbl_fire && (htb.tbl_sym == HTB_IDX_W'(LAST_SYM))) begin
          ld_state_d = L_HDR;
        end
      end
      L_HDR: begin
        if (hdr_fire && htb.hdr_last) begin
          ld_state_d = L_FLUSH;
        end
      end
      L_FLUSH: begin
        if (res_fire && (htb.res_btype == BT_DYNAMIC)) begin
          ld_state_d = L_TBL;
        end else if (fl_pend_q) begin
          ld_state_d = L_RES;
        end
      end
      default: ld_state_d = L_RES;
    endcase
  end

  // Half counts. A half is allocated by a dynamic res beat (res_ready guarantees one is free) and
  // freed by the end of the block that used it; free and allocation may fall in one cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ld_state_q   <= L_RES;
      ld_half_q    <= 1'b0;
      use_half_q   <= 1'b0;
      alloc_cnt_q  <= '0;
      loaded_cnt_q <= '0;
    end else begin
      ld_state_q <= ld_state_d;
      if (loaded) begin
        ld_half_q <= !ld_half_q;
      end
      if (tbl_free_i) begin
        use_half_q <= !use_half_q;
      end
      alloc_cnt_q  <= alloc_cnt_q + 2'(res_fire && (htb.res_btype == BT_DYNAMIC)) - 2'(tbl_free_i);
      loaded_cnt_q <= loaded_cnt_q + 2'(loaded) - 2'(tbl_take_i);
    end
  end

  assign tbl_avail_o = (loaded_cnt_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Block type queue
  // ---------------------------------------------------------------------------------------------
  amp_fifo_sync #(
    .WIDTH(2),
    .DEPTH(2)
  ) u_btq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(res_fire),
    .push_ready_o(bt_push_ready),
    .push_data_i (htb.res_btype),
    .pop_valid_o (bt_valid_o),
    .pop_ready_i (bt_pop_i),
    .pop_data_o  (bt_type_o),
    .level_o     (bt_level)
  );

  // ---------------------------------------------------------------------------------------------
  // Code table writes: the code is reversed over its length (15-bit reversal, right shift by
  // 15 - len) so that the packer can send it from the least significant bit.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [MAX_CODE_LEN-1:0] r;
    for (int unsigned i = 0; i < MAX_CODE_LEN; i++) begin
      r[i] = htb.tbl_code[MAX_CODE_LEN-1-i];
    end
    tbl_rev = r >> (4'(MAX_CODE_LEN) - htb.tbl_len);
    if (htb.tbl_len == '0) begin
      tbl_rev = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= tbl_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_fire) begin
      t1_sym_q <= htb.tbl_sym;
      t1_rev_q <= tbl_rev;
      t1_len_q <= htb.tbl_len;
    end
  end

  assign t1_ent   = {t1_len_q, t1_rev_q};
  assign ll_we    = t1_valid_q && (t1_sym_q < HTB_IDX_W'(LITLEN_SYMS));
  assign d_we     = t1_valid_q && !ll_we;
  assign ll_waddr = {t1_sym_q, ld_half_q};
  assign d_waddr  = {5'(t1_sym_q - HTB_IDX_W'(LITLEN_SYMS)), ld_half_q};

  always_ff @(posedge clk_i) begin
    if (t1_valid_q && (t1_sym_q == HTB_IDX_W'(EOB_SYM))) begin
      eob_code_q[ld_half_q] <= t1_rev_q;
      eob_len_q[ld_half_q]  <= t1_len_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Debug reads: copy 0's read port, while the lookups do not use it (dbg_ok_i: the encoder is
  // stopped and E2 holds no dynamic beat; no lookup is issued in the same cycle either).
  // ---------------------------------------------------------------------------------------------
  logic code_seen_q;  // a dynamic block has started
  logic code_half_q;  // half of the last one started
  logic code_stale_q;  // that half is reserved for a later table
  logic dbg_fire;
  logic dbg_in_range;
  logic dbg_serve;
  logic dbg_rd;
  logic [HTB_IDX_W-1:0] dbg_sym;
  logic rsp_valid_q;
  logic rsp_err_q;
  logic rsp_ll_q;
  logic rsp_zero_q;
  logic [ENT_W-1:0] rsp_ent;
  logic [N_TOK-1:0][$clog2(LL_DEPTH)-1:0] ll_raddr;
  logic [N_TOK-1:0][$clog2(D_DEPTH)-1:0] d_raddr;
  logic [N_TOK-1:0] ll_re;
  logic [N_TOK-1:0] d_re;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      code_seen_q  <= 1'b0;
      code_half_q  <= 1'b0;
      code_stale_q <= 1'b0;
    end else if (tbl_take_i) begin
      code_seen_q  <= 1'b1;
      code_half_q  <= use_half_q;
      code_stale_q <= 1'b0;
    end else if (res_fire && (htb.res_btype == BT_DYNAMIC) && (res_half == code_half_q)) begin
      code_stale_q <= 1'b1;
    end
  end

  assign dbg.req_ready = 1'b1;
  assign dbg_fire = dbg.req_valid;
  assign dbg_sym = HTB_IDX_W'(dbg.req_addr);
  assign dbg_in_range = (dbg.req_addr < DBG_ADDR_W'(HTB_SYMS));
  assign dbg_serve = dbg_fire && dbg_in_range && dbg_ok_i && !lk_re_i &&
      !(code_seen_q && code_stale_q);
  assign dbg_rd = dbg_serve && code_seen_q;

  always_comb begin
    for (int unsigned s = 0; s < N_TOK; s++) begin
      ll_re[s]    = lk_re_i;
      d_re[s]     = lk_re_i;
      ll_raddr[s] = {lk_ll_i[s], lk_half_i};
      d_raddr[s]  = {lk_d_i[s], lk_half_i};
    end
    if (dbg_rd && (dbg_sym < HTB_IDX_W'(LITLEN_SYMS))) begin
      ll_re[0]    = 1'b1;
      ll_raddr[0] = {dbg_sym, code_half_q};
    end
    if (dbg_rd && (dbg_sym >= HTB_IDX_W'(LITLEN_SYMS))) begin
      d_re[0]    = 1'b1;
      d_raddr[0] = {5'(dbg_sym - HTB_IDX_W'(LITLEN_SYMS)), code_half_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= dbg_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_fire) begin
      rsp_err_q  <= !dbg_serve;
      rsp_ll_q   <= (dbg_sym < HTB_IDX_W'(LITLEN_SYMS));
      rsp_zero_q <= !code_seen_q;
    end
  end

  // Data: [3:0] code length, [30:16] the code in stream order (the entries hold it reversed:
  // first stream bit in bit 0), zero above.
  assign rsp_ent = rsp_ll_q ? lk_ll_o[0] : lk_d_o[0];
  assign dbg.rsp_valid = rsp_valid_q;
  assign dbg.rsp_err = rsp_err_q;
  assign dbg.rsp_data = (rsp_zero_q || rsp_err_q) ? '0 :
      DBG_DATA_W'({rsp_ent[MAX_CODE_LEN-1:0], 12'd0, rsp_ent[ENT_W-1-:4]});

  for (genvar s = 0; s < N_TOK; s++) begin : g_copy
    amp_ram_1r1w #(
      .DEPTH(LL_DEPTH),
      .WIDTH(ENT_W)
    ) u_ll (
      .clk_i     (clk_i),
      .we_i      (ll_we),
      .waddr_i   (ll_waddr),
      .wdata_i   (t1_ent),
      .re_i      (ll_re[s]),
      .raddr_i   (ll_raddr[s]),
      .rdata_o   (lk_ll_o[s]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );

    amp_ram_1r1w #(
      .DEPTH(D_DEPTH),
      .WIDTH(ENT_W)
    ) u_d (
      .clk_i     (clk_i),
      .we_i      (d_we),
      .waddr_i   (d_waddr),
      .wdata_i   (t1_ent),
      .re_i      (d_re[s]),
      .raddr_i   (d_raddr[s]),
      .rdata_o   (lk_d_o[s]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Header repacking: each beat is placed above the held bits; a full 64-bit word is written
  // and shifted out. The flush cycle after the last beat writes the rest as the last word.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      h1_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= hdr_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_fire) begin
      h1_bits_q  <= htb.hdr_bits;
      h1_nbits_q <= htb.hdr_nbits;
      h1_last_q  <= htb.hdr_last;
    end
  end

  // Bits of a beat above its length are not trusted: they are cleared before the OR.
  always_comb begin
    logic [HTB_HDR_W-1:0] beat;
    beat = h1_bits_q & ~({HTB_HDR_W{1'b1}} << h1_nbits_q);
    if (h1_nbits_q >= 6'(HTB_HDR_W)) begin
      beat = h1_bits_q;
    end
    hacc_sum = hacc_q | (HACC_W'(beat) << hcnt_q);
    hcnt_sum = hcnt_q + HCNT_W'(h1_nbits_q);
  end

  assign hword_full = h1_valid_q && (hcnt_sum >= HCNT_W'(64));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hcnt_q    <= '0;
      hidx_q    <= '0;
      fl_pend_q <= 1'b0;
    end else begin
      fl_pend_q <= h1_valid_q && h1_last_q;
      if (fl_pend_q) begin
        hcnt_q <= '0;
        hidx_q <= '0;
      end else if (h1_valid_q) begin
        hcnt_q <= hword_full ? (hcnt_sum - HCNT_W'(64)) : hcnt_sum;
        hidx_q <= hidx_q + HWORD_W'(hword_full);
      end
    end
  end

  // Bits above hcnt_q are zero: cleared by the shift of a full word and at the flush.
  always_ff @(posedge clk_i) begin
    if (fl_pend_q || (ld_state_q == L_RES)) begin
      hacc_q <= '0;
    end else if (h1_valid_q) begin
      hacc_q <= hword_full ? (hacc_sum >> 64) : hacc_sum;
    end
  end

  assign hdr_we    = hword_full || (fl_pend_q && (hcnt_q != '0));
  assign hdr_wdata = hword_full ? hacc_sum[63:0] : hacc_q[63:0];
  assign hdr_wword = hidx_q;

  always_ff @(posedge clk_i) begin
    if (fl_pend_q) begin
      hdr_words_q[ld_half_q]    <= hidx_q + HWORD_W'(hcnt_q != '0);
      hdr_lastbits_q[ld_half_q] <= (hcnt_q != '0) ? HBITS_W'(hcnt_q) : HBITS_W'(64);
    end
  end

  amp_ram_1r1w #(
    .DEPTH(HDR_DEPTH),
    .WIDTH(64)
  ) u_hdr (
    .clk_i     (clk_i),
    .we_i      (hdr_we),
    .waddr_i   ({ld_half_q, hdr_wword}),
    .wdata_i   (hdr_wdata),
    .re_i      (hdr_re_i),
    .raddr_i   ({use_half_q, hdr_word_i}),
    .rdata_o   (hdr_rdata_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign use_half_o     = use_half_q;
  assign hdr_words_o    = hdr_words_q[use_half_q];
  assign hdr_lastbits_o = hdr_lastbits_q[use_half_q];
  assign eob_code_o     = eob_code_q[use_half_q];
  assign eob_len_o      = eob_len_q[use_half_q];
endmodule : amp_enc_tbl
