// amp_mlane_hash: hash and bank arbitration stages of the match-search lane (HS, AR).
// A record has NPOS = 2W offsets: a prime window uses all of them, a search window the first
// W (the others are not hashable). HS: per offset the 12-bit hash of its three bytes, the
// folded hash, the bank and the bucket index, and hashability (p + 3 <= seg_end, and in the
// segment's first prime window p >= P0). AR: per bank the winner, the lowest hashable offset
// of the bank (one-hot grant), its offset and bucket index. The record's fourth word (the end
// of a prime window's stored bytes) passes along for the hash table's new buckets.
// Level best: the chain hash of HASH_W - 2 bits gives the bank and the chain index, and the
// record's pass k (chain part) the top two bits of the bucket index. The pass goes along.
// Both registers load on en_i (front enable; bubbles are kept). Latency 2 cycles.
module amp_mlane_hash #(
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
  localparam int unsigned HB_W   = HASH_W - 2
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         en_i,           // front enable
  input  logic                         best_i,         // level best: chain hash
  // Window record from the assembler
  input  logic                         rec_valid_i,
  input  logic [REC_W-1:0]             rec_i,
  input  logic [  W*8-1:0]             xb_i,           // record word y+3
  input  logic [   PW-1:0]             lead_i,         // offsets before P0
  input  logic [      1:0]             pass_i,         // pass of the record (chain part)
  // AR stage register
  output logic                         ar_valid_o,
  output logic [REC_W-1:0]             ar_rec_o,
  output logic [  W*8-1:0]             ar_xb_o,
  output logic [ NPOS-1:0]             ar_hashable_o,  // per offset
  output logic [ NPOS-1:0][BANK_W-1:0] ar_bank_o,
  output logic [ NPOS-1:0][ IDX_W-1:0] ar_idx_o,
  output logic [    B-1:0]             ar_win_v_o,     // per bank: a winner exists
  output logic [    B-1:0][  NPOS-1:0] ar_win_oh_o,    // one-hot winner offset
  output logic [    B-1:0][    PW-1:0] ar_win_pos_o,
  output logic [    B-1:0][ IDX_W-1:0] ar_win_idx_o,
  output logic [      1:0]             ar_pass_o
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

  rec_t                         rec_in;
  logic [ NPOS-1:0]             hashable;
  logic [ NPOS-1:0][HASH_W-1:0] hval;

  logic                         hs_valid_q;
  logic [REC_W-1:0]             hs_rec_q;
  logic [  W*8-1:0]             hs_xb_q;
  logic [ NPOS-1:0]             hs_hashable_q;
  logic [ NPOS-1:0][HASH_W-1:0] hs_hval_q;
  logic [      1:0]             hs_pass_q;

  logic [    B-1:0][  NPOS-1:0] win_oh;
  logic [    B-1:0]             win_v;
  logic [    B-1:0][    PW-1:0] win_pos;
  logic [    B-1:0][ IDX_W-1:0] win_idx;

  assign rec_in = rec_t'(rec_i);

  // -----------------------------------------------------------------------------------------
  // HS: hash of every position (compression algorithm page, "Hash"; level best "Chain hash").
  // Offsets W .. 2W-1 exist in prime windows only; bytes past the record's three words are not
  // needed for a hash. At level best the index is {pass, chain index}: part k of a chain.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NPOS; i++) begin
      logic [ 7:0] b0;
      logic [ 7:0] b1;
      logic [ 7:0] b2;
      logic [11:0] h12;
      b0  = rec_in.bytes[i];
      b1  = rec_in.bytes[i+1];
      b2  = rec_in.bytes[i+2];
      h12 = {b0, 4'h0} ^ {2'b00, b1, 2'b00} ^ {4'h0, b2} ^ {8'h00, b0[7:4]};
      if (best_i) begin
        hval[i] = {pass_i, h12[HB_W-1:0] ^ HB_W'({12'h000, h12} >> HB_W)};
      end else begin
        hval[i] = h12[HASH_W-1:0] ^ HASH_W'({12'h000, h12} >> HASH_W);
      end
      hashable[i] = (rec_in.rem >= 9'(i + 3)) & (PW'(i) >= lead_i) & ((i < W) | rec_in.prime_all);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hs_valid_q <= 1'b0;
    end else if (en_i) begin
      hs_valid_q <= rec_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      hs_rec_q      <= rec_i;
      hs_xb_q       <= xb_i;
      hs_hashable_q <= hashable & {NPOS{rec_valid_i}};
      hs_hval_q     <= hval;
      hs_pass_q     <= pass_i;
    end
  end

  // -----------------------------------------------------------------------------------------
  // AR: bank winner = lowest hashable position of the bank
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      logic [NPOS-1:0] req;
      for (int unsigned i = 0; i < NPOS; i++) begin
        req[i] = hs_hashable_q[i] & (hs_hval_q[i][BANK_W-1:0] == BANK_W'(b));
      end
      win_oh[b] = req & (~req + 1'b1);
      win_v[b]  = (req != '0);
    end
  end

  // Winner position and bucket index through the one-hot grant.
  always_comb begin
    for (int unsigned b = 0; b < B; b++) begin
      win_pos[b] = '0;
      win_idx[b] = '0;
      for (int unsigned i = 0; i < NPOS; i++) begin
        win_pos[b] = win_pos[b] | ({PW{win_oh[b][i]}} & PW'(i));
        win_idx[b] = win_idx[b] | ({IDX_W{win_oh[b][i]}} & hs_hval_q[i][HASH_W-1:BANK_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
    end else if (en_i) begin
      ar_valid_o <= hs_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ar_rec_o      <= hs_rec_q;
      ar_xb_o       <= hs_xb_q;
      ar_hashable_o <= hs_hashable_q;
      ar_win_v_o    <= win_v;
      ar_win_oh_o   <= win_oh;
      ar_win_pos_o  <= win_pos;
      ar_win_idx_o  <= win_idx;
      ar_pass_o     <= hs_pass_q;
      for (int unsigned i = 0; i < NPOS; i++) begin
        ar_bank_o[i] <= hs_hval_q[i][BANK_W-1:0];
        ar_idx_o[i]  <= hs_hval_q[i][HASH_W-1:BANK_W];
      end
    end
  end
endmodule : amp_mlane_hash
