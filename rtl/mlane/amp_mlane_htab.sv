// amp_mlane_htab: hash table of the match-search lane (stages RA, RD and the write-back hold).
// B logical banks; each is two single-port copies (amp_ram_1p, NBKT x BKT_W) and, per bucket in
// flops, the newest-copy bit, the live bit and the epoch parity of its last write. Per enabled
// cycle and bank: the window in AR reads its winner's bucket from the newest copy; the window
// in RD writes its new bucket to the other copy (copy 0 when the bank has no read) and names it
// newest. The read of window y misses the writes of y-1 and y-2, so RD forwards their new
// buckets (index compares made at AR, registered). RD holds the bucket as the sequential
// definition sees it, with its live bit, and the new bucket {winner slot, old slot 0}. A prime
// window (2W offsets) has the same port use: one winner per bank, read and written.
// Level best: a chain is four buckets of a bank (parts 0 .. 3, bucket index {part, chain}),
// one per pass; part 0 takes the winner as above, part k >= 1 takes {old part k-1's slot 1,
// its own old slot 0}, old part k-1 being the previous pass's bucket in RD: the eight-slot
// chain shifts by one. The next window's pass k reads part k after its write is in the RAM, so
// no forwarding hits at level best. Only pass 0 counts drops.
// Invalidation without a clearing pass: every live bit is cleared at the start of a segment,
// and when the written window enters a new epoch (WIN positions) the buckets last written two
// epochs back are cleared, so a live bucket's positions are exact modulo 2^POS_W.
// Stages move on en_i only (RAM accesses too); RAM read data holds while stalled.
// Latency: AR -> RA -> RD, 2 cycles. Debug read (lane idle only): the bucket of dbg_hash_i
// from its newest copy through the RAM wrapper's debug input, its fields the cycle after.
module amp_mlane_htab #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned B      = 16,
  parameter  int unsigned H      = 4096,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned NPOS   = 2 * W,
  localparam int unsigned PW     = LW + 1,
  localparam int unsigned SB     = 2 * W,
  localparam int unsigned LAW    = (SB + W - 1) / W,
  localparam int unsigned RB     = W * (LAW + 1),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned REC_W  = RB * 8 + 9 + 3 + LW + 32 + HWI_W,
  localparam int unsigned BANK_W = $clog2(B),
  localparam int unsigned HASH_W = $clog2(H),
  localparam int unsigned IDX_W  = HASH_W - BANK_W,
  localparam int unsigned NBKT   = H / B,
  localparam int unsigned LWIN   = $clog2(WIN),
  localparam int unsigned POS_W  = LWIN + 2,
  localparam bit          IMPL2  = (HASH_W >= 10),
  localparam int unsigned SD_W   = 8 * (IMPL2 ? SB - 1 : SB),
  localparam int unsigned BKT_W  = 2 * (1 + POS_W + SD_W)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          en_i,            // front enable
  input  logic                          seg_start_i,     // segment starts: table empty
  input  logic                          best_i,          // level best: chains of four parts
  // AR stage register
  input  logic                          ar_valid_i,
  input  logic [ REC_W-1:0]             ar_rec_i,
  input  logic [   W*8-1:0]             ar_xb_i,
  input  logic [  NPOS-1:0]             ar_hashable_i,
  input  logic [  NPOS-1:0][BANK_W-1:0] ar_bank_i,
  input  logic [  NPOS-1:0][ IDX_W-1:0] ar_idx_i,
  input  logic [     B-1:0]             ar_win_v_i,
  input  logic [     B-1:0][  NPOS-1:0] ar_win_oh_i,
  input  logic [     B-1:0][    PW-1:0] ar_win_pos_i,
  input  logic [     B-1:0][ IDX_W-1:0] ar_win_idx_i,
  input  logic [       1:0]             ar_pass_i,       // chain part of the record
  // RD stage register
  output logic                          rd_valid_o,
  output logic [ REC_W-1:0]             rd_rec_o,
  output logic [     W-1:0][BANK_W-1:0] rd_bank_o,       // offsets 0 .. W-1
  output logic [     W-1:0]             rd_served_o,
  output logic [     B-1:0][   BKT_W:0] rd_bucket_o,     // {live, bucket}
  output logic [       1:0]             rd_pass_o,
  // Event
  output logic [       7:0]             evt_drop_o,      // dropped positions, cycle after AR
  // Debug read, only while the lane has no segment; fields valid the cycle after dbg_req_i
  input  logic                          dbg_req_i,
  input  logic [HASH_W-1:0]             dbg_hash_i,      // bucket index: {row, bank}
  output logic                          dbg_live_o,
  output logic                          dbg_s1_valid_o,
  output logic [ POS_W-1:0]             dbg_s1_pos_o,
  output logic [ POS_W-1:0]             dbg_s0_pos_o
);
  typedef struct packed {
    logic [RB-1:0][7:0] bytes;
    logic [8:0]         rem;
    logic               last;
    logic               prime_all;
    logic               has_start;
    logic [LW-1:0]      start_off;
    logic [31:0]        gpos;
    logic [HWI_W-1:0]   wy;
  } rec_t;

  // A slot: valid bit, the lane position modulo 2^POS_W and the stored bytes S[pos + j],
  // j = 0 .. SB-1, zero past seg_end; with IMPL2 byte 2 is left out: the bucket index (at level
  // best the chain hash, 8 bits or more) fixes it once bytes 0 and 1 match. Slot 0 is written
  // valid except in parts 1 .. 3 of a chain, which take it from the previous part's slot 1.
  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] pos;
    logic [SD_W-1:0]  data;
  } slot_t;

  typedef struct packed {
    slot_t s1;  // older
    slot_t s0;  // newer
  } bucket_t;

  typedef struct packed {
    logic    live;
    bucket_t bkt;
  } rbucket_t;

  localparam int unsigned NB_W = $clog2(NBKT);

  initial begin
    if ($bits(bucket_t) != BKT_W) $error("amp_mlane_htab: bucket width mismatch");
    if (NB_W != IDX_W) $error("amp_mlane_htab: index width mismatch");
  end

  // RA stage
  logic                                        ra_valid_q;
  logic    [ REC_W-1:0]                        ra_rec_q;
  logic    [   W*8-1:0]                        ra_xb_q;
  logic    [     W-1:0][BANK_W-1:0]            ra_bank_q;
  logic    [     W-1:0]                        ra_served_q;
  logic    [     B-1:0]                        ra_win_v_q;
  logic    [     B-1:0][  NPOS-1:0]            ra_win_oh_q;
  logic    [     B-1:0][    PW-1:0]            ra_win_pos_q;
  logic    [     B-1:0][ IDX_W-1:0]            ra_win_idx_q;
  logic    [     B-1:0]                        ra_rcopy_q;
  logic    [     B-1:0]                        ra_live_q;
  logic    [     B-1:0]                        ra_fwd1_q;
  logic    [     B-1:0]                        ra_fwd2_q;
  logic    [       1:0]                        ra_pass_q;
  // RD stage and write-back hold
  logic    [     B-1:0]                        rd_win_v_q;
  logic    [     B-1:0][ IDX_W-1:0]            rd_win_idx_q;
  bucket_t [     B-1:0]                        rd_nb_q;
  bucket_t [     B-1:0]                        wb_nb_q;
  // Per bucket: newest copy, live, epoch parity of the last write
  logic    [     B-1:0][  NBKT-1:0]            newest_q;
  logic    [     B-1:0][  NBKT-1:0]            live_q;
  logic    [     B-1:0][  NBKT-1:0]            ep_q;
  logic                                        last_ep_q;

  logic    [  NPOS-1:0]                        served;
  logic    [     B-1:0]                        rcopy;
  logic    [     B-1:0]                        rlive;
  logic    [     B-1:0]                        bkt_live;
  logic                                        wr_ep;
  logic                                        ep_step;
  logic    [     B-1:0]                        wcopy;
  logic    [     B-1:0]                        rd_has;
  logic    [     B-1:0]                        wr_has;
  logic    [     B-1:0]                        fwd1;
  logic    [     B-1:0]                        fwd2;
  logic    [     B-1:0][       1:0]            ram_req;
  logic    [     B-1:0][       1:0]            ram_we;
  logic    [     B-1:0][       1:0][IDX_W-1:0] ram_addr;
  logic    [     B-1:0][       1:0][BKT_W-1:0] ram_wdata;
  logic    [     B-1:0][       1:0][BKT_W-1:0] ram_rdata;
  bucket_t [     B-1:0]                        bucket;
  bucket_t [     B-1:0]                        nb;
  rec_t                                        ra_rec;
  logic    [  RB+W-1:0][       7:0]            rec_ext;
  rec_t                                        rd_rec;
  logic    [       4:0]                        drop_cnt;
  // Debug read
  logic    [BANK_W-1:0]                        dbg_bank;
  logic    [ IDX_W-1:0]                        dbg_idx;
  logic    [     B-1:0][       1:0]            dbg_ram_req;
  logic    [BANK_W-1:0]                        dbg_bank_q;
  logic                                        dbg_copy_q;
  logic                                        dbg_live_q;
  bucket_t                                     dbg_bkt;

  assign ra_rec = rec_t'(ra_rec_q);
  assign rd_rec = rec_t'(rd_rec_o);

  // -----------------------------------------------------------------------------------------
  // Served positions: same bucket index as the bank winner (combinational from AR)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    drop_cnt = '0;
    for (int unsigned i = 0; i < NPOS; i++) begin
      served[i] = ar_hashable_i[i] & (ar_idx_i[i] == ar_win_idx_i[ar_bank_i[i]]);
      drop_cnt  = drop_cnt + ((ar_hashable_i[i] && !served[i]) ? 5'd1 : 5'd0);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Port use per bank: read copy = newest, write copy = the other one
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      rd_has[b] = ar_valid_i & ar_win_v_i[b];
      wr_has[b] = rd_valid_o & rd_win_v_q[b];
      rcopy[b]  = newest_q[b][ar_win_idx_i[b]];
      rlive[b]  = live_q[b][ar_win_idx_i[b]];
      wcopy[b]  = rd_has[b] ? ~rcopy[b] : 1'b0;
      // Forwarding selects for the window now in AR: y-1 is in RA, y-2 is in RD.
      fwd1[b]   = rd_has[b] & ra_valid_q & ra_win_v_q[b] & (ar_win_idx_i[b] == ra_win_idx_q[b]);
      fwd2[b]   = rd_has[b] & wr_has[b] & (ar_win_idx_i[b] == rd_win_idx_q[b]);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        logic rd_here;
        logic wr_here;
        rd_here = rd_has[b] & (rcopy[b] == 1'(c));
        wr_here = wr_has[b] & (wcopy[b] == 1'(c));
        ram_req[b][c]   = en_i & (rd_here | wr_here);
        ram_we[b][c]    = wr_here;
        ram_addr[b][c]  = rd_here ? ar_win_idx_i[b] : rd_win_idx_q[b];
        ram_wdata[b][c] = rd_nb_q[b];
      end
    end
  end

  for (genvar b = 0; b < B; b++) begin : g_bank
    for (genvar c = 0; c < 2; c++) begin : g_copy
      amp_ram_1p #(
        .DEPTH(NBKT),
        .WIDTH(BKT_W)
      ) u_ram (
        .clk_i     (clk_i),
        .req_i     (ram_req[b][c]),
        .we_i      (ram_we[b][c]),
        .addr_i    (ram_addr[b][c]),
        .wdata_i   (ram_wdata[b][c]),
        .rdata_o   (ram_rdata[b][c]),
        .dbg_req_i (dbg_ram_req[b][c]),
        .dbg_addr_i(dbg_idx)
      );
    end
  end

  // -----------------------------------------------------------------------------------------
  // Debug read: the newest copy of the bucket's bank, through the wrapper's debug input. The
  // lane has no segment, so no user access is made to any copy in this cycle.
  // -----------------------------------------------------------------------------------------
  assign dbg_bank = dbg_hash_i[BANK_W-1:0];
  assign dbg_idx  = dbg_hash_i[HASH_W-1:BANK_W];

  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        dbg_ram_req[b][c] = dbg_req_i & (dbg_bank == BANK_W'(b)) & (newest_q[b][dbg_idx] == 1'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_req_i) begin
      dbg_bank_q <= dbg_bank;
      dbg_copy_q <= newest_q[dbg_bank][dbg_idx];
      dbg_live_q <= live_q[dbg_bank][dbg_idx];
    end
  end

  assign dbg_bkt        = bucket_t'(ram_rdata[dbg_bank_q][dbg_copy_q]);
  assign dbg_live_o     = dbg_live_q;
  assign dbg_s1_valid_o = dbg_bkt.s1.valid;
  assign dbg_s1_pos_o   = dbg_bkt.s1.pos;
  assign dbg_s0_pos_o   = dbg_bkt.s0.pos;

  // Newest-copy bits: set by every write. Without a live bucket the copy read does not matter,
  // so the bits are not cleared at a segment start.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newest_q <= '0;
    end else begin
      for (int unsigned b = 0; b < B; b++) begin
        if (en_i && wr_has[b]) begin
          newest_q[b][rd_win_idx_q[b]] <= wcopy[b];
        end
      end
    end
  end

  // Epoch of the window in RD: its lane position divided by WIN, parity only. Windows reach RD
  // in position order, W positions apart, so the epoch steps by at most one per window.
  assign wr_ep   = rd_rec.gpos[LWIN];
  assign ep_step = en_i & rd_valid_o & (wr_ep != last_ep_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_ep_q <= 1'b0;
    end else if (seg_start_i) begin
      last_ep_q <= 1'b0;
    end else if (en_i && rd_valid_o) begin
      last_ep_q <= wr_ep;
    end
  end

  // Live bits. A write makes its bucket live in the window's epoch E. When the written window
  // enters epoch E, the buckets last written in E-2 (same parity) are cleared: every later
  // window is more than WIN past their positions, so no candidate of them is usable. A live
  // bucket was therefore written in E-1 or E (E-2 when read in the cycle of its clear), and
  // the read window is at most three windows ahead of the written one: slot 0 is less than
  // 3*WIN + 6*W positions old and slot 1 less than that older than slot 0, which
  // POS_W = log2(WIN) + 2 bits resolve exactly (amp_mlane_cmp).
  for (genvar b = 0; b < B; b++) begin : g_live
    logic [NBKT-1:0] live_set;  // the bucket written in this cycle
    logic [NBKT-1:0] live_clr;  // buckets last written two epochs back
    assign live_set = (en_i && wr_has[b]) ? (NBKT'(1) << rd_win_idx_q[b]) : '0;
    assign live_clr = {NBKT{ep_step}} & ~(ep_q[b] ^{NBKT{wr_ep}});
    always_ff @(posedge clk_i) begin
      if (!rst_ni || seg_start_i) begin
        live_q[b] <= '0;
      end else begin
        live_q[b] <= live_set | (live_q[b] & ~live_clr);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < B; b++) begin
      if (en_i && wr_has[b]) begin
        ep_q[b][rd_win_idx_q[b]] <= wr_ep;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // RA stage register
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ra_valid_q <= 1'b0;
    end else if (en_i) begin
      ra_valid_q <= ar_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ra_rec_q     <= ar_rec_i;
      ra_xb_q      <= ar_xb_i;
      ra_bank_q    <= ar_bank_i[W-1:0];
      ra_served_q  <= served[W-1:0];
      ra_win_v_q   <= ar_win_v_i & {B{ar_valid_i}};
      ra_win_oh_q  <= ar_win_oh_i;
      ra_win_pos_q <= ar_win_pos_i;
      ra_win_idx_q <= ar_win_idx_i;
      ra_rcopy_q   <= rcopy;
      ra_live_q    <= rlive;
      ra_fwd1_q    <= fwd1;
      ra_fwd2_q    <= fwd2;
      ra_pass_q    <= ar_pass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_drop_o <= '0;
    end else begin
      evt_drop_o <= (en_i && ar_valid_i && (ar_pass_i == 2'd0)) ? 8'(drop_cnt) : 8'h00;
    end
  end

  // -----------------------------------------------------------------------------------------
  // RD: forwarding and new bucket
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      bucket_t ram_bkt;
      ram_bkt = bucket_t'(ram_rdata[b][ra_rcopy_q[b]]);
      if (ra_fwd1_q[b]) begin
        bucket[b] = rd_nb_q[b];
      end else if (ra_fwd2_q[b]) begin
        bucket[b] = wb_nb_q[b];
      end else begin
        bucket[b] = ram_bkt;
      end
      // A forwarded bucket was written by this segment one or two windows ago.
      bkt_live[b] = ra_fwd1_q[b] | ra_fwd2_q[b] | ra_live_q[b];
    end
  end

  // The winner's stored bytes: offsets up to 2W-1 of a prime window need the record's fourth
  // word. Window starts are multiples of W (search) or 2W (prime), so the winner's offset is
  // ORed into the window position.
  assign rec_ext = {ra_xb_q, ra_rec.bytes};

  // Level best, parts 1 .. 3: slot 0 is the previous part's slot 1, from the RD register,
  // which holds the previous pass (same window, same winners) while this pass is in RA.
  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      logic     [SB-1:0][7:0] wdat;
      rbucket_t               prev;
      wdat = '0;
      for (int unsigned i = 0; i < NPOS; i++) begin
        wdat = wdat | ({(SB * 8) {ra_win_oh_q[b][i]}} & rec_ext[i+:SB]);
      end
      prev = rbucket_t'(rd_bucket_o[b]);
      if (best_i && (ra_pass_q != 2'd0)) begin
        nb[b].s0.valid = prev.live & prev.bkt.s1.valid;
        nb[b].s0.pos   = prev.bkt.s1.pos;
        nb[b].s0.data  = prev.bkt.s1.data;
      end else begin
        nb[b].s0.valid = 1'b1;
        nb[b].s0.pos   = ra_rec.gpos[POS_W-1:0] | POS_W'(ra_win_pos_q[b]);
        nb[b].s0.data  = IMPL2 ? SD_W'({wdat[SB-1:3], wdat[1:0]}) : SD_W'(wdat);
      end
      nb[b].s1.valid = bkt_live[b] & bucket[b].s0.valid;
      nb[b].s1.pos   = bucket[b].s0.pos;
      nb[b].s1.data  = bucket[b].s0.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      rd_win_v_q <= '0;
    end else if (en_i) begin
      rd_valid_o <= ra_valid_q;
      rd_win_v_q <= ra_win_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rd_rec_o     <= ra_rec_q;
      rd_bank_o    <= ra_bank_q;
      rd_served_o  <= ra_served_q;
      rd_win_idx_q <= ra_win_idx_q;
      rd_pass_o    <= ra_pass_q;
      rd_nb_q      <= nb;
      wb_nb_q      <= rd_nb_q;
      for (int unsigned b = 0; b < B; b++) begin
        rd_bucket_o[b] <= rbucket_t'{live: bkt_live[b], bkt: bucket[b]};
      end
    end
  end
endmodule : amp_mlane_htab
