// amp_seg_cks_fin: finalization of a stream's last beat in the checksum engine. Takes the lane
// context read for the last beat (CRC register, block CRC G, a before and a + S after, b + W,
// byte count, n) and completes crc = Z_n(crc) ^ G ^ 0xFFFFFFFF, applying the zero-advance
// matrices by the bits of n, and b = b + W + n * a from shifted partial products, then reduces
// a and b below 65521 by folding and one conditional subtraction each.
// Latency: 6 cycles from last_valid_i to res_valid_o (one-cycle pulse); one stream per cycle;
// no stall.
module amp_seg_cks_fin
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned A_W        = ADLER_A_W,
  localparam int unsigned X_W        = ADLER_X_W
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Last beat of a stream, after the context read
  input  logic              last_valid_i,
  input  logic [LANE_W-1:0] last_lane_i,
  input  logic [ CNT_W-1:0] last_n_i,
  input  logic [      31:0] last_crc_i,     // CRC register before the beat
  input  logic [      31:0] last_blk_i,     // CRC of the block from a zero register
  input  logic [   A_W-1:0] last_a_old_i,   // a before the beat
  input  logic [   A_W-1:0] last_a_i,       // a after the beat, folded
  input  logic [   X_W-1:0] last_b_i,       // b + W, without n * a
  input  logic [      31:0] last_cnt_i,     // byte count after the beat
  // Result (one-cycle pulse)
  output logic              res_valid_o,
  output logic [LANE_W-1:0] res_lane_o,
  output logic [      31:0] res_crc32_o,
  output logic [      31:0] res_adler32_o,
  output logic [      31:0] res_isize_o
);
  localparam int unsigned LG = $clog2(DATA_BYTES);
  localparam int unsigned NJ = LG + 1;  // bits of n
  localparam int unsigned NP = (NJ + 1) / 2;  // pairs of partial products
  localparam crc_mat_t [CKS_LG_MAX:0] ZERO_MAT = crc_zero_mats();

  if (LG > CKS_LG_MAX) begin : g_bad_data_bytes
    $error("amp_seg_cks_fin: DATA_BYTES must be at most 32");
  end

  localparam int unsigned NA_W = X_W;
  localparam int unsigned F1_BITS = 3;  // zero-byte powers applied in F1: 1, 2, 4 bytes

  logic              f0_valid_q;
  logic [LANE_W-1:0] f0_lane_q;
  logic [ CNT_W-1:0] f0_n_q;
  logic [      31:0] f0_crc_q;
  logic [      31:0] f0_blk_q;
  logic [   A_W-1:0] f0_a_old_q;
  logic [   A_W-1:0] f0_a_q;
  logic [   X_W-1:0] f0_b_q;
  logic [      31:0] f0_cnt_q;
  logic [      31:0] f0_crc_adv;
  logic [  NA_W-1:0] f0_pp      [NP];
  logic              f1_valid_q;
  logic [LANE_W-1:0] f1_lane_q;
  logic [ CNT_W-1:0] f1_n_q;
  logic [      31:0] f1_crc_q;
  logic [      31:0] f1_blk_q;
  logic [  NA_W-1:0] f1_pp_q    [NP];
  logic [   A_W-1:0] f1_a_q;
  logic [   X_W-1:0] f1_b_q;
  logic [      31:0] f1_cnt_q;
  logic [      31:0] f1_crc_adv;
  logic [  NA_W-1:0] f1_na;
  logic              f2_valid_q;
  logic [LANE_W-1:0] f2_lane_q;
  logic [      31:0] f2_crc_q;
  logic [  NA_W-1:0] f2_na_q;
  logic [   A_W-1:0] f2_a_q;
  logic [   X_W-1:0] f2_b_q;
  logic [      31:0] f2_cnt_q;
  logic              f3_valid_q;
  logic [LANE_W-1:0] f3_lane_q;
  logic [      31:0] f3_crc_q;
  logic [      15:0] f3_a_q;
  logic [   X_W-1:0] f3_b_q;
  logic [      31:0] f3_cnt_q;
  logic              f4_valid_q;
  logic [LANE_W-1:0] f4_lane_q;
  logic [      31:0] f4_crc_q;
  logic [      15:0] f4_a_q;
  logic [   A_W-1:0] f4_b_q;
  logic [      31:0] f4_cnt_q;
  logic              f5_valid_q;
  logic [LANE_W-1:0] f5_lane_q;
  logic [      31:0] f5_crc_q;
  logic [      31:0] f5_adler_q;
  logic [      31:0] f5_cnt_q;

  // Z_1, Z_2, Z_4 by n[2:0]; n * a partial products in pairs of bits.
  always_comb begin
    f0_crc_adv = f0_crc_q;
    for (int unsigned j = 0; j < F1_BITS; j++) begin
      if (f0_n_q[j]) begin
        f0_crc_adv = crc_mul(ZERO_MAT[j], f0_crc_adv);
      end
    end
    for (int unsigned k = 0; k < NP; k++) begin
      f0_pp[k] = f0_n_q[2*k] ? (NA_W'(f0_a_old_q) << (2 * k)) : '0;
      if (2 * k + 1 < NJ) begin
        if (f0_n_q[2*k+1]) begin
          f0_pp[k] = f0_pp[k] + (NA_W'(f0_a_old_q) << (2 * k + 1));
        end
      end
    end
  end

  // Z_8 .. Z_DATA_BYTES by the upper bits of n.
  always_comb begin
    f1_crc_adv = f1_crc_q;
    for (int unsigned j = F1_BITS; j <= LG; j++) begin
      if (f1_n_q[j]) begin
        f1_crc_adv = crc_mul(ZERO_MAT[j], f1_crc_adv);
      end
    end
    f1_na = '0;
    for (int unsigned k = 0; k < NP; k++) begin
      f1_na = f1_na + f1_pp_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f0_valid_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
      f5_valid_q <= 1'b0;
    end else begin
      f0_valid_q <= last_valid_i;
      f1_valid_q <= f0_valid_q;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
      f4_valid_q <= f3_valid_q;
      f5_valid_q <= f4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_valid_i) begin
      f0_lane_q  <= last_lane_i;
      f0_n_q     <= last_n_i;
      f0_crc_q   <= last_crc_i;
      f0_blk_q   <= last_blk_i;
      f0_a_old_q <= last_a_old_i;
      f0_a_q     <= last_a_i;
      f0_b_q     <= last_b_i;
      f0_cnt_q   <= last_cnt_i;
    end
    if (f0_valid_q) begin
      f1_lane_q <= f0_lane_q;
      f1_n_q    <= f0_n_q;
      f1_crc_q  <= f0_crc_adv;
      f1_blk_q  <= f0_blk_q;
      f1_pp_q   <= f0_pp;
      f1_a_q    <= f0_a_q;
      f1_b_q    <= f0_b_q;
      f1_cnt_q  <= f0_cnt_q;
    end
    if (f1_valid_q) begin
      f2_lane_q <= f1_lane_q;
      f2_crc_q  <= f1_crc_adv ^ f1_blk_q ^ CRC_INIT;
      f2_na_q   <= f1_na;
      f2_a_q    <= f1_a_q;
      f2_b_q    <= f1_b_q;
      f2_cnt_q  <= f1_cnt_q;
    end
    if (f2_valid_q) begin
      f3_lane_q <= f2_lane_q;
      f3_crc_q  <= f2_crc_q;
      f3_a_q    <= adler_reduce(f2_a_q);
      f3_b_q    <= f2_b_q + f2_na_q;
      f3_cnt_q  <= f2_cnt_q;
    end
    if (f3_valid_q) begin
      f4_lane_q <= f3_lane_q;
      f4_crc_q  <= f3_crc_q;
      f4_a_q    <= f3_a_q;
      f4_b_q    <= adler_fold(f3_b_q);
      f4_cnt_q  <= f3_cnt_q;
    end
    if (f4_valid_q) begin
      f5_lane_q  <= f4_lane_q;
      f5_crc_q   <= f4_crc_q;
      f5_adler_q <= {adler_reduce(f4_b_q), f4_a_q};
      f5_cnt_q   <= f4_cnt_q;
    end
  end

  assign res_valid_o   = f5_valid_q;
  assign res_lane_o    = f5_lane_q;
  assign res_crc32_o   = f5_crc_q;
  assign res_adler32_o = f5_adler_q;
  assign res_isize_o   = f5_cnt_q;
endmodule : amp_seg_cks_fin
