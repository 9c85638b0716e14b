// amp_seg_cks: checksum engine of the segment unit. CRC-32 (reflected, 0xEDB88320) and Adler-32
// of each lane's byte stream at one beat of up to DATA_BYTES bytes per cycle, one context per
// lane. Beats come from the feeders by request/grant: round robin, never the lane granted in
// the previous cycle, so a lane's context update may span two stages. Every beat but a stream's
// last holds DATA_BYTES bytes; bytes at and above nbytes are undefined and masked here.
// A beat's bytes are placed at the end of a DATA_BYTES block behind zero bytes; then
// crc' = Z_n(crc) ^ G(block) with constant XOR matrices (computed by constant functions), and
// a' = a + S, b' = b + n * a + W (mod 65521) with S the byte sum and W the sum of
// (DATA_BYTES - p) * byte[p]. a and b are kept below 2^17 by folding (2^16 = 15 mod 65521) and
// reduced at the end by a conditional subtraction; no modulo operator.
// The last beat is completed in amp_seg_cks_fin. Latency: the result of a stream (res_valid_o
// pulse with the lane) comes 14 cycles after the grant of its last beat. No stall.
module amp_seg_cks
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // Beats from the feeders (request/grant; a beat is taken in the cycle of its grant)
  input  logic [NUM_CLANES-1:0]                   beat_req_i,
  output logic [NUM_CLANES-1:0]                   beat_gnt_o,
  input  logic [NUM_CLANES-1:0][DATA_BYTES*8-1:0] beat_data_i,
  input  logic [NUM_CLANES-1:0][       CNT_W-1:0] beat_nbytes_i,
  input  logic [NUM_CLANES-1:0]                   beat_last_i,
  // Result of a stream (one-cycle pulse)
  output logic                                    res_valid_o,
  output logic [    LANE_W-1:0]                   res_lane_o,
  output logic [          31:0]                   res_crc32_o,
  output logic [          31:0]                   res_adler32_o,
  output logic [          31:0]                   res_isize_o
);
  localparam int unsigned DB = DATA_BYTES;
  localparam int unsigned LG = $clog2(DATA_BYTES);  // log2 of the block size
  localparam int unsigned NG = DATA_BYTES / 8;  // groups of 8 bytes
  localparam int unsigned NJ = LG + 1;  // weight bits: weights 1 .. DATA_BYTES
  localparam int unsigned NP = (NJ + 1) / 2;  // pairs of weighted sums
  localparam int unsigned S_W = 8 + $clog2(DATA_BYTES + 1);  // byte sum
  localparam int unsigned G_W = 11;  // sum of 8 bytes
  localparam int unsigned W_W = $clog2(255 * DATA_BYTES * (DATA_BYTES + 1) / 2 + 1);
  localparam int unsigned A_W = ADLER_A_W;
  localparam int unsigned X_W = ADLER_X_W;

  typedef logic [31:0][DB*8-1:0] crc_data_mat_t;

  // Elaboration-time checks: whole groups of 8 bytes, a power of two, at most 32 bytes.
  localparam bit DATA_BYTES_OK = (DB >= 8) && (DB <= 32) && ((DB & (DB - 1)) == 0);
  localparam bit NUM_CLANES_OK = (NUM_CLANES >= 1);

  if (!DATA_BYTES_OK) begin : g_bad_data_bytes
    $error("amp_seg_cks: DATA_BYTES must be 8, 16 or 32");
  end
  if (!NUM_CLANES_OK) begin : g_bad_num_clanes
    $error("amp_seg_cks: NUM_CLANES must be at least 1");
  end

  // -------------------------------------------------------------------------------------------
  // Constant functions: CRC data matrix, balanced sums (the rest is in amp_seg_pkg)
  // -------------------------------------------------------------------------------------------
  // Rows of the matrix from a block (data bit t = bit t mod 8 of byte t / 8, processed in order
  // of t) to the register, from a zero register: a one at bit t gives the polynomial, shifted by
  // the remaining bits.
  function automatic crc_data_mat_t crc_data_mat();
    crc_data_mat_t m;
    logic [31:0] c;
    m = '0;
    c = CRC_POLY;
    for (int t = DB * 8 - 1; t >= 0; t--) begin
      for (int unsigned r = 0; r < 32; r++) begin
        m[r][t] = c[r];
      end
      c = crc_zero_bit(c);
    end
    return m;
  endfunction

  // Zero-advance matrices; the full beat uses ZERO_MAT[LG].
  localparam crc_mat_t [CKS_LG_MAX:0] ZERO_MAT = crc_zero_mats();
  localparam crc_data_mat_t DATA_MAT = crc_data_mat();

  function automatic logic [31:0] crc_block(input logic [DB*8-1:0] d);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) begin
      r[i] = ^(DATA_MAT[i] & d);
    end
    return r;
  endfunction



  // Balanced sum of 8 bytes.
  function automatic logic [G_W-1:0] sum8(input logic [7:0] b[8]);
    logic [G_W-1:0] acc[8];
    for (int unsigned i = 0; i < 8; i++) begin
      acc[i] = G_W'(b[i]);
    end
    for (int unsigned w = 4; w >= 1; w = w / 2) begin
      for (int unsigned i = 0; i < w; i++) begin
        acc[i] = acc[2*i] + acc[2*i+1];
      end
    end
    return acc[0];
  endfunction

  // Balanced sum of the group sums.
  function automatic logic [S_W-1:0] sum_groups(input logic [G_W-1:0] g[NG]);
    logic [S_W-1:0] acc[NG];
    for (int unsigned i = 0; i < NG; i++) begin
      acc[i] = S_W'(g[i]);
    end
    for (int unsigned w = NG / 2; w >= 1; w = w / 2) begin
      for (int unsigned i = 0; i < w; i++) begin
        acc[i] = acc[2*i] + acc[2*i+1];
      end
    end
    return acc[0];
  endfunction

  // -------------------------------------------------------------------------------------------
  // C0: arbitration and input register
  // -------------------------------------------------------------------------------------------
  logic [NUM_CLANES-1:0] eligible;
  logic [NUM_CLANES-1:0] gnt;
  logic [    LANE_W-1:0] gnt_idx;
  logic                  gnt_valid;
  logic [NUM_CLANES-1:0] gnt_prev_q;

  // A lane granted in the previous cycle waits one cycle: its context is being written.
  assign eligible = beat_req_i & ~gnt_prev_q;

  amp_rr_arb #(
    .N(NUM_CLANES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (eligible),
    .advance_i  (gnt_valid),
    .gnt_o      (gnt),
    .gnt_idx_o  (gnt_idx),
    .gnt_valid_o(gnt_valid)
  );

  assign beat_gnt_o = gnt;

  logic              c0_valid_q;
  logic [LANE_W-1:0] c0_lane_q;
  logic [  DB*8-1:0] c0_data_q;
  logic [ CNT_W-1:0] c0_n_q;
  logic              c0_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c0_valid_q <= 1'b0;
      gnt_prev_q <= '0;
    end else begin
      c0_valid_q <= gnt_valid;
      gnt_prev_q <= gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      c0_lane_q <= gnt_idx;
      c0_data_q <= beat_data_i[gnt_idx];
      c0_n_q    <= beat_nbytes_i[gnt_idx];
      c0_last_q <= beat_last_i[gnt_idx];
    end
  end

  // -------------------------------------------------------------------------------------------
  // C1, C2: mask bytes at and above n, place the bytes behind DATA_BYTES - n zero bytes
  // -------------------------------------------------------------------------------------------
  logic [ CNT_W-1:0] c0_shift;
  logic [  DB*8-1:0] c0_masked;
  logic              c1_valid_q;
  logic [LANE_W-1:0] c1_lane_q;
  logic [  DB*8-1:0] c1_data_q;
  logic [ CNT_W-1:0] c1_n_q;
  logic              c1_last_q;
  logic [       2:0] c1_shift_lo_q;
  logic              c2_valid_q;
  logic [LANE_W-1:0] c2_lane_q;
  logic [  DB*8-1:0] c2_data_q;
  logic [ CNT_W-1:0] c2_n_q;
  logic              c2_last_q;

  assign c0_shift = CNT_W'(DB) - c0_n_q;

  always_comb begin
    for (int unsigned p = 0; p < DB; p++) begin
      c0_masked[8*p+:8] = (CNT_W'(p) < c0_n_q) ? c0_data_q[8*p+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= c0_valid_q;
      c2_valid_q <= c1_valid_q;
    end
  end

  // Shift amounts in bits: upper bits of the byte shift in C1, the lower three in C2.
  always_ff @(posedge clk_i) begin
    if (c0_valid_q) begin
      c1_lane_q     <= c0_lane_q;
      c1_data_q     <= c0_masked << {c0_shift[CNT_W-1:3], 6'b0};
      c1_n_q        <= c0_n_q;
      c1_last_q     <= c0_last_q;
      c1_shift_lo_q <= c0_shift[2:0];
    end
    if (c1_valid_q) begin
      c2_lane_q <= c1_lane_q;
      c2_data_q <= c1_data_q << {c1_shift_lo_q, 3'b0};
      c2_n_q    <= c1_n_q;
      c2_last_q <= c1_last_q;
    end
  end

  // -------------------------------------------------------------------------------------------
  // C3 .. C6: CRC of the block, byte sum S and weighted sum W
  // -------------------------------------------------------------------------------------------
  logic [   G_W-1:0] c2_gsum    [NG];
  logic [   G_W-1:0] c2_tsum    [NJ] [NG];
  logic              c3_valid_q;
  logic [LANE_W-1:0] c3_lane_q;
  logic [ CNT_W-1:0] c3_n_q;
  logic              c3_last_q;
  logic [      31:0] c3_crc_q;
  logic [   G_W-1:0] c3_gsum_q  [NG];
  logic [   G_W-1:0] c3_tsum_q  [NJ] [NG];
  logic              c4_valid_q;
  logic [LANE_W-1:0] c4_lane_q;
  logic [ CNT_W-1:0] c4_n_q;
  logic              c4_last_q;
  logic [      31:0] c4_crc_q;
  logic [   S_W-1:0] c4_s_q;
  logic [   S_W-1:0] c4_t_q     [NJ];
  logic              c5_valid_q;
  logic [LANE_W-1:0] c5_lane_q;
  logic [ CNT_W-1:0] c5_n_q;
  logic              c5_last_q;
  logic [      31:0] c5_crc_q;
  logic [   S_W-1:0] c5_s_q;
  logic [   W_W-1:0] c5_wp_q    [NP];
  logic              c6_valid_q;
  logic [LANE_W-1:0] c6_lane_q;
  logic [ CNT_W-1:0] c6_n_q;
  logic              c6_last_q;
  logic [      31:0] c6_crc_q;
  logic [   S_W-1:0] c6_s_q;
  logic [   W_W-1:0] c6_w_q;
  logic [   W_W-1:0] c5_w;

  // Group sums; byte p of the block has weight DATA_BYTES - p.
  always_comb begin
    logic [7:0] bytes [8];
    logic [7:0] tbytes[8];
    for (int unsigned g = 0; g < NG; g++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        bytes[i] = c2_data_q[8*(8*g+i)+:8];
      end
      c2_gsum[g] = sum8(bytes);
      for (int unsigned j = 0; j < NJ; j++) begin
        for (int unsigned i = 0; i < 8; i++) begin
          tbytes[i] = (((DB - (8 * g + i)) >> j) & 1) != 0 ? bytes[i] : 8'h00;
        end
        c2_tsum[j][g] = sum8(tbytes);
      end
    end
  end

  always_comb begin
    c5_w = '0;
    for (int unsigned k = 0; k < NP; k++) begin
      c5_w = c5_w + c5_wp_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
      c5_valid_q <= 1'b0;
      c6_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q;
      c5_valid_q <= c4_valid_q;
      c6_valid_q <= c5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      c3_lane_q <= c2_lane_q;
      c3_n_q    <= c2_n_q;
      c3_last_q <= c2_last_q;
      c3_crc_q  <= crc_block(c2_data_q);
      c3_gsum_q <= c2_gsum;
      c3_tsum_q <= c2_tsum;
    end
    if (c3_valid_q) begin
      c4_lane_q <= c3_lane_q;
      c4_n_q    <= c3_n_q;
      c4_last_q <= c3_last_q;
      c4_crc_q  <= c3_crc_q;
      c4_s_q    <= sum_groups(c3_gsum_q);
      for (int unsigned j = 0; j < NJ; j++) begin
        c4_t_q[j] <= sum_groups(c3_tsum_q[j]);
      end
    end
    if (c4_valid_q) begin
      c5_lane_q <= c4_lane_q;
      c5_n_q    <= c4_n_q;
      c5_last_q <= c4_last_q;
      c5_crc_q  <= c4_crc_q;
      c5_s_q    <= c4_s_q;
      for (int unsigned k = 0; k < NP; k++) begin
        if (2 * k + 1 < NJ) begin
          c5_wp_q[k] <= (W_W'(c4_t_q[2*k]) << (2 * k)) + (W_W'(c4_t_q[2*k+1]) << (2 * k + 1));
        end else begin
          c5_wp_q[k] <= W_W'(c4_t_q[2*k]) << (2 * k);
        end
      end
    end
    if (c5_valid_q) begin
      c6_lane_q <= c5_lane_q;
      c6_n_q    <= c5_n_q;
      c6_last_q <= c5_last_q;
      c6_crc_q  <= c5_crc_q;
      c6_s_q    <= c5_s_q;
      c6_w_q    <= c5_w;
    end
  end

  // -------------------------------------------------------------------------------------------
  // C7, C8: lane context read, sums, fold and write back
  // -------------------------------------------------------------------------------------------
  logic [      31:0] ctx_crc_q  [NUM_CLANES];
  logic [   A_W-1:0] ctx_a_q    [NUM_CLANES];
  logic [   A_W-1:0] ctx_b_q    [NUM_CLANES];
  logic [      31:0] ctx_cnt_q  [NUM_CLANES];
  logic [      31:0] c6_ctx_crc;
  logic [   A_W-1:0] c6_ctx_a;
  logic [   A_W-1:0] c6_ctx_b;
  logic [      31:0] c6_ctx_cnt;
  logic              c7_valid_q;
  logic [LANE_W-1:0] c7_lane_q;
  logic [ CNT_W-1:0] c7_n_q;
  logic              c7_last_q;
  logic [      31:0] c7_crc_q;
  logic [      31:0] c7_blk_q;
  logic [   A_W-1:0] c7_a_old_q;
  logic [   X_W-1:0] c7_a_sum_q;
  logic [   X_W-1:0] c7_b_sum_q;
  logic [      31:0] c7_cnt_q;
  logic [   A_W-1:0] c7_a_fold;
  logic [   A_W-1:0] c7_b_fold;

  assign c6_ctx_crc = ctx_crc_q[c6_lane_q];
  assign c6_ctx_a   = ctx_a_q[c6_lane_q];
  assign c6_ctx_b   = ctx_b_q[c6_lane_q];
  assign c6_ctx_cnt = ctx_cnt_q[c6_lane_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c7_valid_q <= 1'b0;
    end else begin
      c7_valid_q <= c6_valid_q;
    end
  end

  // A full beat advances the register by DATA_BYTES bytes (matrix ZERO_MAT[LG]) and b by
  // DATA_BYTES * a; the last beat's n * a and Z_n are applied in F1 .. F3.
  always_ff @(posedge clk_i) begin
    if (c6_valid_q) begin
      c7_lane_q  <= c6_lane_q;
      c7_n_q     <= c6_n_q;
      c7_last_q  <= c6_last_q;
      c7_crc_q   <= c6_last_q ? c6_ctx_crc : (crc_mul(ZERO_MAT[LG], c6_ctx_crc) ^ c6_crc_q);
      c7_blk_q   <= c6_crc_q;
      c7_a_old_q <= c6_ctx_a;
      c7_a_sum_q <= X_W'(c6_ctx_a) + X_W'(c6_s_q);
      if (c6_last_q) begin
        c7_b_sum_q <= X_W'(c6_ctx_b) + X_W'(c6_w_q);
      end else begin
        c7_b_sum_q <= X_W'(c6_ctx_b) + (X_W'(c6_ctx_a) << LG) + X_W'(c6_w_q);
      end
      c7_cnt_q <= c6_ctx_cnt + 32'(c6_n_q);
    end
  end

  assign c7_a_fold = adler_fold(c7_a_sum_q);
  assign c7_b_fold = adler_fold(c7_b_sum_q);

  // The context of the lane is written at the end of C8; the lane's next beat reads it in C7
  // of a later cycle (no back-to-back grants of one lane).
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ctx_crc_q[l] <= CRC_INIT;
        ctx_a_q[l]   <= A_W'(1);
        ctx_b_q[l]   <= '0;
        ctx_cnt_q[l] <= '0;
      end else if (c7_valid_q && (c7_lane_q == LANE_W'(l))) begin
        if (c7_last_q) begin
          ctx_crc_q[l] <= CRC_INIT;
          ctx_a_q[l]   <= A_W'(1);
          ctx_b_q[l]   <= '0;
          ctx_cnt_q[l] <= '0;
        end else begin
          ctx_crc_q[l] <= c7_crc_q;
          ctx_a_q[l]   <= c7_a_fold;
          ctx_b_q[l]   <= c7_b_fold;
          ctx_cnt_q[l] <= c7_cnt_q;
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Last beat of a stream: Z_n, n * a and the final reduction
  // -------------------------------------------------------------------------------------------
  amp_seg_cks_fin #(
    .NUM_CLANES(NUM_CLANES),
    .DATA_BYTES(DATA_BYTES)
  ) u_fin (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .last_valid_i (c7_valid_q & c7_last_q),
    .last_lane_i  (c7_lane_q),
    .last_n_i     (c7_n_q),
    .last_crc_i   (c7_crc_q),
    .last_blk_i   (c7_blk_q),
    .last_a_old_i (c7_a_old_q),
    .last_a_i     (c7_a_fold),
    .last_b_i     (c7_b_sum_q),
    .last_cnt_i   (c7_cnt_q),
    .res_valid_o  (res_valid_o),
    .res_lane_o   (res_lane_o),
    .res_crc32_o  (res_crc32_o),
    .res_adler32_o(res_adler32_o),
    .res_isize_o  (res_isize_o)
  );
endmodule : amp_seg_cks
