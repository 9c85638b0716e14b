// amp_mlane_htab: hash table of the match-search lane (stages RA, RD and the write-back hold).
// B logical banks; each is two single-port copies (amp_ram_1p, NBKT x BKT_W) and a newest-copy
// bit per bucket in flops. Per enabled cycle and bank: the window in AR reads its winner's
// bucket from the newest copy; the window in RD writes its new bucket to the other copy (copy 0
// when the bank has no read) and names it newest. The read of window y misses the writes of
// y-1 and y-2, so RD forwards their new buckets (index compares made at AR, registered).
// RD holds the bucket as the sequential definition sees it and the new bucket
// {winner slot, old slot 0}. Stages move on en_i only (RAM accesses too); RAM read data holds
// while stalled. Clearing pass: NBKT cycles writing empty buckets to both copies of all banks.
// Latency: AR -> RA -> RD, 2 cycles.
module amp_mlane_htab #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned B      = 16,
  parameter  int unsigned H      = 4096,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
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
  localparam int unsigned BKT_W  = 2 * (1 + 32 + 8 * SB)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         en_i,           // front enable
  // Clearing pass
  input  logic                         clear_start_i,  // start a clearing pass
  output logic                         clear_busy_o,
  // AR stage register
  input  logic                         ar_valid_i,
  input  logic [REC_W-1:0]             ar_rec_i,
  input  logic [    W-1:0]             ar_hashable_i,
  input  logic [    W-1:0][BANK_W-1:0] ar_bank_i,
  input  logic [    W-1:0][ IDX_W-1:0] ar_idx_i,
  input  logic [    W-1:0][      31:0] ar_lo_i,
  input  logic [    B-1:0]             ar_win_v_i,
  input  logic [    B-1:0][     W-1:0] ar_win_oh_i,
  input  logic [    B-1:0][    LW-1:0] ar_win_pos_i,
  input  logic [    B-1:0][ IDX_W-1:0] ar_win_idx_i,
  // RD stage register
  output logic                         rd_valid_o,
  output logic [REC_W-1:0]             rd_rec_o,
  output logic [    W-1:0][BANK_W-1:0] rd_bank_o,
  output logic [    W-1:0][      31:0] rd_lo_o,
  output logic [    W-1:0]             rd_served_o,
  output logic [    B-1:0][ BKT_W-1:0] rd_bucket_o,
  // Event
  output logic [      7:0]             evt_drop_o      // dropped positions, one cycle after AR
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

  typedef struct packed {
    logic               valid;
    logic [31:0]        pos;    // global position of the candidate
    logic [SB-1:0][7:0] data;   // data[j] = S[pos + j], zero past seg_end
  } slot_t;

  typedef struct packed {
    slot_t s1;  // older
    slot_t s0;  // newer
  } bucket_t;

  localparam int unsigned NB_W = $clog2(NBKT);

  initial begin
    if ($bits(bucket_t) != BKT_W) $error("amp_mlane_htab: bucket width mismatch");
    if (NB_W != IDX_W) $error("amp_mlane_htab: index width mismatch");
  end

  // RA stage
  logic                                       ra_valid_q;
  logic    [REC_W-1:0]                        ra_rec_q;
  logic    [    W-1:0][BANK_W-1:0]            ra_bank_q;
  logic    [    W-1:0][      31:0]            ra_lo_q;
  logic    [    W-1:0]                        ra_served_q;
  logic    [    B-1:0]                        ra_win_v_q;
  logic    [    B-1:0][     W-1:0]            ra_win_oh_q;
  logic    [    B-1:0][    LW-1:0]            ra_win_pos_q;
  logic    [    B-1:0][ IDX_W-1:0]            ra_win_idx_q;
  logic    [    B-1:0]                        ra_rcopy_q;
  logic    [    B-1:0]                        ra_fwd1_q;
  logic    [    B-1:0]                        ra_fwd2_q;
  // RD stage and write-back hold
  logic    [    B-1:0]                        rd_win_v_q;
  logic    [    B-1:0][ IDX_W-1:0]            rd_win_idx_q;
  bucket_t [    B-1:0]                        rd_nb_q;
  bucket_t [    B-1:0]                        wb_nb_q;
  // Newest copy per bucket
  logic    [    B-1:0][  NBKT-1:0]            newest_q;
  // Clearing pass
  logic                                       clr_busy_q;
  logic    [IDX_W-1:0]                        clr_idx_q;

  logic    [    W-1:0]                        served;
  logic    [    B-1:0]                        rcopy;
  logic    [    B-1:0]                        wcopy;
  logic    [    B-1:0]                        rd_has;
  logic    [    B-1:0]                        wr_has;
  logic    [    B-1:0]                        fwd1;
  logic    [    B-1:0]                        fwd2;
  logic    [    B-1:0][       1:0]            ram_req;
  logic    [    B-1:0][       1:0]            ram_we;
  logic    [    B-1:0][       1:0][IDX_W-1:0] ram_addr;
  logic    [    B-1:0][       1:0][BKT_W-1:0] ram_wdata;
  logic    [    B-1:0][       1:0][BKT_W-1:0] ram_rdata;
  bucket_t [    B-1:0]                        bucket;
  bucket_t [    B-1:0]                        nb;
  rec_t                                       ra_rec;
  logic    [      3:0]                        drop_cnt;

  assign ra_rec = rec_t'(ra_rec_q);
  assign clear_busy_o = clr_busy_q;

  // -----------------------------------------------------------------------------------------
  // Served positions: same bucket index as the bank winner (combinational from AR)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    drop_cnt = '0;
    for (int unsigned i = 0; i < W; i++) begin
      served[i] = ar_hashable_i[i] & (ar_idx_i[i] == ar_win_idx_i[ar_bank_i[i]]);
      drop_cnt  = drop_cnt + ((ar_hashable_i[i] && !served[i]) ? 4'd1 : 4'd0);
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
        if (clr_busy_q) begin
          ram_req[b][c]   = 1'b1;
          ram_we[b][c]    = 1'b1;
          ram_addr[b][c]  = clr_idx_q;
          ram_wdata[b][c] = '0;
        end else begin
          ram_req[b][c]   = en_i & (rd_here | wr_here);
          ram_we[b][c]    = wr_here;
          ram_addr[b][c]  = rd_here ? ar_win_idx_i[b] : rd_win_idx_q[b];
          ram_wdata[b][c] = rd_nb_q[b];
        end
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
        .dbg_req_i (1'b0),
        .dbg_addr_i('0)
      );
    end
  end

  // Newest-copy bits: set by every write; cleared by the clearing pass.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < B; b++) begin
      if (clr_busy_q) begin
        newest_q[b][clr_idx_q] <= 1'b0;
      end else if (en_i && wr_has[b]) begin
        newest_q[b][rd_win_idx_q[b]] <= wcopy[b];
      end
    end
  end

  // Clearing pass counter.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clr_busy_q <= 1'b0;
      clr_idx_q  <= '0;
    end else if (clear_start_i) begin
      clr_busy_q <= 1'b1;
      clr_idx_q  <= '0;
    end else if (clr_busy_q) begin
      clr_idx_q <= clr_idx_q + 1'b1;
      if (clr_idx_q == IDX_W'(NBKT - 1)) begin
        clr_busy_q <= 1'b0;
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
      ra_bank_q    <= ar_bank_i;
      ra_lo_q      <= ar_lo_i;
      ra_served_q  <= served;
      ra_win_v_q   <= ar_win_v_i & {B{ar_valid_i}};
      ra_win_oh_q  <= ar_win_oh_i;
      ra_win_pos_q <= ar_win_pos_i;
      ra_win_idx_q <= ar_win_idx_i;
      ra_rcopy_q   <= rcopy;
      ra_fwd1_q    <= fwd1;
      ra_fwd2_q    <= fwd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_drop_o <= '0;
    end else begin
      evt_drop_o <= (en_i && ar_valid_i) ? 8'(drop_cnt) : 8'h00;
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
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      logic [SB-1:0][7:0] wdat;
      wdat = '0;
      for (int unsigned i = 0; i < W; i++) begin
        for (int unsigned j = 0; j < SB; j++) begin
          wdat[j] = wdat[j] | ({8{ra_win_oh_q[b][i]}} & ra_rec.bytes[i+j]);
        end
      end
      nb[b].s0.valid = 1'b1;
      nb[b].s0.pos   = {ra_rec.gpos[31:LW], ra_win_pos_q[b]};
      nb[b].s0.data  = wdat;
      nb[b].s1       = bucket[b].s0;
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
      rd_lo_o      <= ra_lo_q;
      rd_served_o  <= ra_served_q;
      rd_win_idx_q <= ra_win_idx_q;
      rd_nb_q      <= nb;
      wb_nb_q      <= rd_nb_q;
      for (int unsigned b = 0; b < B; b++) begin
        rd_bucket_o[b] <= bucket[b];
      end
    end
  end
endmodule : amp_mlane_htab
