// amp_seg_comb: checksum combine of the segment unit. Takes one segment contribution per cycle
// at most (job slot, segment CRC-32 and Adler-32, bytes after the segment in the job) and adds
// it to the slot's accumulators in any arrival order:
//   crc = XOR of Z_after(crc_k);  A = 1 + sum (a_k - 1);  B = sum (b_k + after * (a_k - 1))
// (mod 65521). Z_after is applied by one stage per bit of after (a constant matrix of the 2^j-byte
// zero advance, XOR trees, a 2:1 mux); the Adler-32 terms by folding, one 16 x 16 product and
// conditional subtractions, no modulo operator. A slot is cleared by slot_start_i with its segment
// count (up to SEG_MAX_ALL); done_o[s] is high once it holds that many contributions, cnt_o[s]
// counts them.
// Latency: contribution to accumulator 34 cycles; never stalls.
module amp_seg_comb
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned JOB_SLOTS = 4,
  localparam int unsigned SLOT_W    = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Slot start: clear the accumulators, expect seg_cnt_i contributions
  input  logic [JOB_SLOTS-1:0]                slot_start_i,
  input  logic [SEG_CNT_W-1:0]                seg_cnt_i,
  // Contribution of one segment
  input  logic                                in_valid_i,
  input  logic [   SLOT_W-1:0]                in_slot_i,
  input  logic [         31:0]                in_crc32_i,
  input  logic [         31:0]                in_adler32_i,
  input  logic [    LEN_W-1:0]                in_after_i,
  // Combined values per slot
  output logic [JOB_SLOTS-1:0]                done_o,
  output logic [JOB_SLOTS-1:0][SEG_CNT_W-1:0] cnt_o,         // contributions accumulated
  output logic [JOB_SLOTS-1:0][         31:0] crc32_o,
  output logic [JOB_SLOTS-1:0][         31:0] adler32_o
);
  localparam int unsigned STAGES = CRC_POW_N;  // one stage per bit of after
  localparam crc_mat_t [CRC_POW_N-1:0] ZPOW = crc_zero_pows();
  localparam logic [15:0] ADLER_MAX = 16'd65520;

  if (LEN_W != CRC_POW_N) begin : g_bad_len_w
    $error("amp_seg_comb: LEN_W must equal the number of zero-advance powers");
  end

  // -------------------------------------------------------------------------------------------
  // CRC-32: Z_after by the bits of after, stage j applies 2^j bytes
  // -------------------------------------------------------------------------------------------
  logic [  STAGES:0]             v_q;
  logic [  STAGES:0][SLOT_W-1:0] slot_q;
  logic [  STAGES:0][      31:0] crc_q;
  logic [STAGES-1:0][ LEN_W-1:0] after_q;  // the last stage needs no bit of after

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v_q <= '0;
    end else begin
      v_q <= {v_q[STAGES-1:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      slot_q[0]  <= in_slot_i;
      crc_q[0]   <= in_crc32_i;
      after_q[0] <= in_after_i;
    end
  end

  for (genvar j = 0; j < STAGES; j++) begin : g_crc_stage
    always_ff @(posedge clk_i) begin
      if (v_q[j]) begin
        slot_q[j+1] <= slot_q[j];
        crc_q[j+1]  <= after_q[j][j] ? crc_mul(ZPOW[j], crc_q[j]) : crc_q[j];
      end
    end
    if (j + 1 < STAGES) begin : g_after
      always_ff @(posedge clk_i) begin
        if (v_q[j]) begin
          after_q[j+1] <= after_q[j];
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Adler-32 terms: c = a - 1, x = b + (after mod 65521) * c, both mod 65521
  // -------------------------------------------------------------------------------------------
  logic [         15:0] a1_q;  // stage 1
  logic [         15:0] b1_q;
  logic [         20:0] af1_q;
  logic [         15:0] c2_q;  // stage 2
  logic [         15:0] b2_q;
  logic [ADLER_A_W-1:0] af2_q;
  logic [         15:0] c3_q;  // stage 3
  logic [         15:0] b3_q;
  logic [         15:0] af3_q;
  logic [         15:0] c4_q;  // stage 4
  logic [         15:0] b4_q;
  logic [         31:0] prod4_q;
  logic [         15:0] c5_q;  // stage 5
  logic [         15:0] b5_q;
  logic [         20:0] p5_q;
  logic [         15:0] c6_q;  // stage 6
  logic [         15:0] b6_q;
  logic [ADLER_A_W-1:0] p6_q;
  logic [         15:0] c7_q;  // stage 7
  logic [ADLER_A_W-1:0] x7_q;
  logic [         15:0] c8_q;  // stage 8
  logic [         15:0] x8_q;

  // The a and b of the contribution ride on stage 0 with the CRC input.
  logic [         31:0] adler0_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      adler0_q <= in_adler32_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_q[0]) begin
      a1_q  <= adler0_q[15:0];
      b1_q  <= adler0_q[31:16];
      af1_q <= adler_fold32(after_q[0]);
    end
    if (v_q[1]) begin
      c2_q  <= (a1_q == '0) ? ADLER_MAX : a1_q - 16'd1;
      b2_q  <= b1_q;
      af2_q <= adler_fold21(af1_q);
    end
    if (v_q[2]) begin
      c3_q  <= c2_q;
      b3_q  <= b2_q;
      af3_q <= adler_reduce(af2_q);
    end
    if (v_q[3]) begin
      c4_q    <= c3_q;
      b4_q    <= b3_q;
      prod4_q <= af3_q * c3_q;
    end
    if (v_q[4]) begin
      c5_q <= c4_q;
      b5_q <= b4_q;
      p5_q <= adler_fold32(prod4_q);
    end
    if (v_q[5]) begin
      c6_q <= c5_q;
      b6_q <= b5_q;
      p6_q <= adler_fold21(p5_q);
    end
    if (v_q[6]) begin
      c7_q <= c6_q;
      x7_q <= ADLER_A_W'(adler_reduce(p6_q)) + ADLER_A_W'(b6_q);
    end
    if (v_q[7]) begin
      c8_q <= c7_q;
      x8_q <= adler_reduce(x7_q);
    end
  end

  // Delay the Adler-32 terms to the CRC result's stage.
  localparam int unsigned ADLER_DELAY = STAGES - 8;

  logic [ADLER_DELAY-1:0][15:0] c_dly_q;
  logic [ADLER_DELAY-1:0][15:0] x_dly_q;

  for (genvar d = 0; d < ADLER_DELAY; d++) begin : g_adler_delay
    if (d == 0) begin : g_first
      always_ff @(posedge clk_i) begin
        if (v_q[8]) begin
          c_dly_q[0] <= c8_q;
          x_dly_q[0] <= x8_q;
        end
      end
    end else begin : g_next
      always_ff @(posedge clk_i) begin
        if (v_q[8+d]) begin
          c_dly_q[d] <= c_dly_q[d-1];
          x_dly_q[d] <= x_dly_q[d-1];
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Accumulators per slot (result stage STAGES)
  // -------------------------------------------------------------------------------------------
  logic [JOB_SLOTS-1:0][         31:0] acc_crc_q;
  logic [JOB_SLOTS-1:0][         15:0] acc_a_q;
  logic [JOB_SLOTS-1:0][         15:0] acc_b_q;
  logic [JOB_SLOTS-1:0][SEG_CNT_W-1:0] cnt_q;
  logic [JOB_SLOTS-1:0][SEG_CNT_W-1:0] need_q;
  logic                                add_valid;
  logic [   SLOT_W-1:0]                add_slot;
  logic [         15:0]                add_c;
  logic [         15:0]                add_x;

  assign add_valid = v_q[STAGES];
  assign add_slot  = slot_q[STAGES];
  assign add_c     = c_dly_q[ADLER_DELAY-1];
  assign add_x     = x_dly_q[ADLER_DELAY-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q  <= '0;
      need_q <= '0;
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (slot_start_i[s]) begin
          cnt_q[s]  <= '0;
          need_q[s] <= seg_cnt_i;
        end else if (add_valid && add_slot == SLOT_W'(s)) begin
          cnt_q[s] <= cnt_q[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (slot_start_i[s]) begin
        acc_crc_q[s] <= '0;
        acc_a_q[s]   <= 16'd1;
        acc_b_q[s]   <= '0;
      end else if (add_valid && add_slot == SLOT_W'(s)) begin
        acc_crc_q[s] <= acc_crc_q[s] ^ crc_q[STAGES];
        acc_a_q[s]   <= adler_reduce(ADLER_A_W'(acc_a_q[s]) + ADLER_A_W'(add_c));
        acc_b_q[s]   <= adler_reduce(ADLER_A_W'(acc_b_q[s]) + ADLER_A_W'(add_x));
      end
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_out
    assign done_o[s]    = (cnt_q[s] == need_q[s]);
    assign cnt_o[s]     = cnt_q[s];
    assign crc32_o[s]   = acc_crc_q[s];
    assign adler32_o[s] = {acc_b_q[s], acc_a_q[s]};
  end
endmodule : amp_seg_comb
