// amp_mlane: match-search lane and match selector of one compression lane.
// Turns the bytes of a segment into its literal and match tokens as the compression algorithm
// page defines them: prime bytes at 2W per beat and cycle (inserted, no lookup), segment bytes
// at W = CLANE_BYTES per beat and cycle; hash of every position, banked two-copy hash
// table (one read and one write per bank and cycle), two-slot buckets with forwarding, compare
// on the 2W bytes stored with each candidate, match extension through the history RAM, greedy
// or one-position lazy selection; at level best eight-slot hash chains (four passes per window
// through the hash table, one chain part each) and two-position lazy selection. One window per
// cycle on any data (one per four cycles at level best); up to W tokens per beat.
// Pipeline (unstalled): the tokens of window y can be taken 18 cycles after the beat that
// completes its look-ahead. Handshakes: valid/ready on seg, bytes_in and tok; a stage stalls
// only its upstream; skid buffers around the selector. The unit page gives the stage timing.
// Debug reads of the hash table and history (amp_dbgrd_if) are served while no segment runs.
module amp_mlane
  import amp_pkg::*;
#(
  parameter int unsigned CLANE_BYTES  = SRV_CLANE_BYTES,   // bytes per cycle (W)
  parameter int unsigned HASH_BANKS   = SRV_HASH_BANKS,    // hash banks (B)
  parameter int unsigned HASH_BUCKETS = SRV_HASH_BUCKETS,  // buckets, all banks (H)
  parameter int unsigned CWIN_BYTES   = SRV_CWIN_BYTES     // compression window (WIN)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // Segment command from the segment scheduler
         amp_seg_if.dst          seg,
  // Prime beats (2 * CLANE_BYTES), then segment beats (CLANE_BYTES) of the lane's positions
         amp_bs_if.dst           bytes_in,
  // Tokens of the segment (N_TOK = CLANE_BYTES)
         amp_tok_if.src          tok,
  // Events (per cycle)
  output logic             [7:0] evt_drop_o,   // hashable positions dropped by bank conflicts
  output logic             [7:0] evt_lit_o,    // literal tokens in the beat taken this cycle
  output logic             [7:0] evt_match_o,  // match tokens in the beat taken this cycle
  output logic             [7:0] evt_chain_o,  // level best: chain candidates compared
  // Level best lengths (BEST_NICE, BEST_GOOD registers), taken with each segment command
  input  logic             [8:0] best_nice_i,
  input  logic             [8:0] best_good_i,
  // Debug reads (debug and performance unit): hash table and history
         amp_dbgrd_if.unit       dbg_hash,
         amp_dbgrd_if.unit       dbg_chist
);
  localparam int unsigned W = CLANE_BYTES;
  localparam int unsigned B = HASH_BANKS;
  localparam int unsigned H = HASH_BUCKETS;
  localparam int unsigned WIN = CWIN_BYTES;
  localparam int unsigned LW = $clog2(W);
  localparam int unsigned PW = LW + 1;
  localparam int unsigned NPOS = 2 * W;  // offsets of a record (prime window)
  localparam int unsigned SB = 2 * W;  // stored bytes per hash-table slot
  localparam int unsigned LAW = (SB + W - 1) / W;
  localparam int unsigned RB = W * (LAW + 1);
  localparam int unsigned KMAX = 32;
  localparam int unsigned HWORDS = WIN / W + KMAX;
  localparam int unsigned HWI_W = $clog2(HWORDS);
  localparam int unsigned HROWS = HWORDS / 4;
  localparam int unsigned ROW_W = $clog2(HROWS);
  localparam int unsigned REC_W = RB * 8 + 9 + 3 + LW + 32 + HWI_W;
  localparam int unsigned BANK_W = $clog2(B);
  localparam int unsigned HASH_W = $clog2(H);
  localparam int unsigned IDX_W = HASH_W - BANK_W;
  localparam int unsigned POS_W = $clog2(WIN) + 2;  // slot position width
  localparam int unsigned SD_W = 8 * ((HASH_W >= 10) ? SB - 1 : SB);  // stored bytes per slot
  localparam int unsigned BKT_W = 2 * (1 + POS_W + SD_W);
  localparam int unsigned EX_W = W + 1 + (LW + 1) + 16 + 1 + 9 + 4 + 9 + 2 + 2 * ROW_W + LW;
  localparam int unsigned SREC_W = RB * 8 + 3 + LW + W + W * TOKEN_W + (W - 1) * W + W * EX_W;
  localparam int unsigned GRP_W = 2 + TOKEN_W + W + W * TOKEN_W;
  localparam int unsigned CNT_W = $clog2(W + 1);

  // ---------------------------------------------------------------------------------------------
  // Legal parameter combinations
  // ---------------------------------------------------------------------------------------------
  initial begin
    if ((W != 4) && (W != 8)) $error("amp_mlane: CLANE_BYTES must be 4 or 8");
    if ((B < 2) || (B > 16) || ((B & (B - 1)) != 0)) begin
      $error("amp_mlane: HASH_BANKS must be a power of two, 2 .. 16");
    end
    if ((H < 4 * B) || (H > 4096) || ((H & (H - 1)) != 0)) begin
      $error("amp_mlane: HASH_BUCKETS must be a power of two, 4*HASH_BANKS .. 4096");
    end
    if ((WIN < 1024) || (WIN > MAX_DISTANCE) || ((WIN & (WIN - 1)) != 0)) begin
      $error("amp_mlane: CWIN_BYTES must be a power of two, 1024 .. 32768");
    end
  end

  // The byte port carries prime beats of 2W bytes (elaboration-time check).
  if (bytes_in.DATA_BYTES != 2 * W) begin : g_bad_port
    $error("amp_mlane: bytes_in must be 2 * CLANE_BYTES bytes wide");
  end

  // Segment control
  logic                          seg_start;
  logic                          seg_run;
  logic [      31:0]             span;
  logic [    PW-1:0]             pad;
  logic [      31:0]             nprime;
  logic                          lazy;
  logic                          best;
  logic [       4:0]             nice;
  logic [       4:0]             good;
  logic                          seg_done;
  // Assembler and history writes
  logic                          fe_en;
  logic                          consume;
  logic                          hw_we;
  logic                          hw_pair;
  logic [ HWI_W-1:0]             hw_idx;
  logic [ 2*W*8-1:0]             hw_data;
  logic                          asm_valid;
  logic [ REC_W-1:0]             asm_rec;
  logic [   W*8-1:0]             asm_xb;
  logic [    PW-1:0]             asm_lead;
  logic [       1:0]             asm_pass;
  // AR stage
  logic                          ar_valid;
  logic [ REC_W-1:0]             ar_rec;
  logic [   W*8-1:0]             ar_xb;
  logic [  NPOS-1:0]             ar_hashable;
  logic [  NPOS-1:0][BANK_W-1:0] ar_bank;
  logic [  NPOS-1:0][ IDX_W-1:0] ar_idx;
  logic [     B-1:0]             ar_win_v;
  logic [     B-1:0][  NPOS-1:0] ar_win_oh;
  logic [     B-1:0][    PW-1:0] ar_win_pos;
  logic [     B-1:0][ IDX_W-1:0] ar_win_idx;
  logic [       1:0]             ar_pass;
  // RD stage
  logic                          rd_valid;
  logic [ REC_W-1:0]             rd_rec;
  logic [     W-1:0][BANK_W-1:0] rd_bank;
  logic [     W-1:0]             rd_served;
  logic [     B-1:0][   BKT_W:0] rd_bucket;
  logic [       1:0]             rd_pass;
  // C2 stage
  logic                          c2_valid;
  logic [ REC_W-1:0]             c2_rec;
  logic [     W-1:0]             c2_hm;
  logic [     W-1:0][       4:0] c2_lc;
  logic [     W-1:0][       4:0] c2_ls;
  logic [     W-1:0][      15:0] c2_dist;
  // Selector
  logic                          t3_valid;
  logic                          t3_ready;
  logic [SREC_W-1:0]             t3_srec;
  logic                          hr_re;
  logic [       1:0]             hr_abank;
  logic [ ROW_W-1:0]             hr_row0;
  logic [ ROW_W-1:0]             hr_row1;
  logic [       3:0][   W*8-1:0] hr_rdata;
  logic                          grp_valid;
  logic                          grp_ready;
  logic [ GRP_W-1:0]             grp;
  logic [ CNT_W-1:0]             tok_count;
  // Debug reads
  logic                          ht_dbg_req;
  logic [HASH_W-1:0]             ht_dbg_hash;
  logic                          ht_dbg_live;
  logic                          ht_dbg_s1_valid;
  logic [ POS_W-1:0]             ht_dbg_s1_pos;
  logic [ POS_W-1:0]             ht_dbg_s0_pos;
  logic                          hr_dbg_req;
  logic [ ROW_W-1:0]             hr_dbg_row;

  amp_mlane_ctrl #(
    .W(W)
  ) u_ctrl (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seg_valid_i(seg.valid),
    .seg_ready_o(seg.ready),
    .seg_cmd_i  (seg.cmd),
    .start_o    (seg_start),
    .run_o      (seg_run),
    .span_o     (span),
    .pad_o      (pad),
    .nprime_o   (nprime),
    .lazy_o     (lazy),
    .best_o     (best),
    .best_nice_i(best_nice_i),
    .best_good_i(best_good_i),
    .nice_o     (nice),
    .good_o     (good),
    .seg_done_i (seg_done)
  );

  amp_mlane_asm #(
    .W  (W),
    .WIN(WIN)
  ) u_asm (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (seg_start),
    .run_i      (seg_run),
    .span_i     (span),
    .pad_i      (pad),
    .nprime_i   (nprime),
    .consume_i  (consume),
    .best_i     (best),
    .in_valid_i (bytes_in.valid),
    .in_ready_o (bytes_in.ready),
    .in_data_i  (bytes_in.data),
    .in_nbytes_i(bytes_in.nbytes),
    .in_last_i  (bytes_in.last),
    .hw_we_o    (hw_we),
    .hw_pair_o  (hw_pair),
    .hw_idx_o   (hw_idx),
    .hw_data_o  (hw_data),
    .en_i       (fe_en),
    .rec_valid_o(asm_valid),
    .rec_o      (asm_rec),
    .xb_o       (asm_xb),
    .lead_o     (asm_lead),
    .pass_o     (asm_pass)
  );

  amp_mlane_hash #(
    .W  (W),
    .B  (B),
    .H  (H),
    .WIN(WIN)
  ) u_hash (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .en_i         (fe_en),
    .best_i       (best),
    .rec_valid_i  (asm_valid),
    .rec_i        (asm_rec),
    .xb_i         (asm_xb),
    .lead_i       (asm_lead),
    .pass_i       (asm_pass),
    .ar_valid_o   (ar_valid),
    .ar_rec_o     (ar_rec),
    .ar_xb_o      (ar_xb),
    .ar_hashable_o(ar_hashable),
    .ar_bank_o    (ar_bank),
    .ar_idx_o     (ar_idx),
    .ar_win_v_o   (ar_win_v),
    .ar_win_oh_o  (ar_win_oh),
    .ar_win_pos_o (ar_win_pos),
    .ar_win_idx_o (ar_win_idx),
    .ar_pass_o    (ar_pass)
  );

  amp_mlane_htab #(
    .W  (W),
    .B  (B),
    .H  (H),
    .WIN(WIN)
  ) u_htab (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .en_i          (fe_en),
    .seg_start_i   (seg_start),
    .best_i        (best),
    .ar_valid_i    (ar_valid),
    .ar_rec_i      (ar_rec),
    .ar_xb_i       (ar_xb),
    .ar_hashable_i (ar_hashable),
    .ar_bank_i     (ar_bank),
    .ar_idx_i      (ar_idx),
    .ar_win_v_i    (ar_win_v),
    .ar_win_oh_i   (ar_win_oh),
    .ar_win_pos_i  (ar_win_pos),
    .ar_win_idx_i  (ar_win_idx),
    .ar_pass_i     (ar_pass),
    .rd_valid_o    (rd_valid),
    .rd_rec_o      (rd_rec),
    .rd_bank_o     (rd_bank),
    .rd_served_o   (rd_served),
    .rd_bucket_o   (rd_bucket),
    .rd_pass_o     (rd_pass),
    .evt_drop_o    (evt_drop_o),
    .dbg_req_i     (ht_dbg_req),
    .dbg_hash_i    (ht_dbg_hash),
    .dbg_live_o    (ht_dbg_live),
    .dbg_s1_valid_o(ht_dbg_s1_valid),
    .dbg_s1_pos_o  (ht_dbg_s1_pos),
    .dbg_s0_pos_o  (ht_dbg_s0_pos)
  );

  amp_mlane_cmp #(
    .W  (W),
    .B  (B),
    .H  (H),
    .WIN(WIN)
  ) u_cmp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_i       (fe_en),
    .best_i     (best),
    .nice_i     (nice),
    .rd_valid_i (rd_valid),
    .rd_rec_i   (rd_rec),
    .rd_bank_i  (rd_bank),
    .rd_served_i(rd_served),
    .rd_bucket_i(rd_bucket),
    .rd_pass_i  (rd_pass),
    .c2_valid_o (c2_valid),
    .c2_rec_o   (c2_rec),
    .c2_hm_o    (c2_hm),
    .c2_lc_o    (c2_lc),
    .c2_ls_o    (c2_ls),
    .c2_dist_o  (c2_dist),
    .evt_chain_o(evt_chain_o)
  );

  amp_mlane_chain #(
    .W  (W),
    .WIN(WIN)
  ) u_chain (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .lazy_i    (lazy),
    .best_i    (best),
    .good_i    (good),
    .c2_valid_i(c2_valid),
    .c2_rec_i  (c2_rec),
    .c2_hm_i   (c2_hm),
    .c2_lc_i   (c2_lc),
    .c2_ls_i   (c2_ls),
    .c2_dist_i (c2_dist),
    .fe_en_o   (fe_en),
    .t3_valid_o(t3_valid),
    .t3_ready_i(t3_ready),
    .t3_srec_o (t3_srec)
  );

  amp_mlane_hist #(
    .W  (W),
    .WIN(WIN)
  ) u_hist (
    .clk_i  (clk_i),
    .we_i   (hw_we),
    .pair_i (hw_pair),
    .widx_i (hw_idx),
    .wdata_i(hw_data),
    .re_i   (hr_re),
    .abank_i(hr_abank),
    .row0_i (hr_row0),
    .row1_i   (hr_row1),
    .rdata_o  (hr_rdata),
    .dbg_req_i(hr_dbg_req),
    .dbg_row_i(hr_dbg_row)
  );

  amp_mlane_dbg #(
    .W  (W),
    .H  (H),
    .WIN(WIN)
  ) u_dbg (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .idle_i       (seg.ready),
    .dbg_hash     (dbg_hash),
    .dbg_chist    (dbg_chist),
    .ht_req_o     (ht_dbg_req),
    .ht_hash_o    (ht_dbg_hash),
    .ht_live_i    (ht_dbg_live),
    .ht_s1_valid_i(ht_dbg_s1_valid),
    .ht_s1_pos_i  (ht_dbg_s1_pos),
    .ht_s0_pos_i  (ht_dbg_s0_pos),
    .hr_req_o     (hr_dbg_req),
    .hr_row_o     (hr_dbg_row),
    .hr_rdata_i   (hr_rdata)
  );

  amp_mlane_sel #(
    .W  (W),
    .WIN(WIN)
  ) u_sel (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (t3_valid),
    .in_ready_o (t3_ready),
    .in_srec_i  (t3_srec),
    .hr_re_o    (hr_re),
    .hr_abank_o (hr_abank),
    .hr_row0_o  (hr_row0),
    .hr_row1_o  (hr_row1),
    .hr_rdata_i (hr_rdata),
    .grp_valid_o(grp_valid),
    .grp_ready_i(grp_ready),
    .grp_o      (grp),
    .consume_o  (consume)
  );

  amp_mlane_tokout #(
    .W(W)
  ) u_tokout (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .grp_valid_i(grp_valid),
    .grp_ready_o(grp_ready),
    .grp_i      (grp),
    .tok_valid_o(tok.valid),
    .tok_ready_i(tok.ready),
    .tok_o      (tok.tok),
    .tok_count_o(tok_count),
    .tok_last_o (tok.last),
    .evt_lit_o  (evt_lit_o),
    .evt_match_o(evt_match_o),
    .seg_done_o (seg_done)
  );

  assign tok.count = tok_count;
  assign tok.eob   = 1'b0;
  assign tok.cred  = 1'b0;
endmodule : amp_mlane
