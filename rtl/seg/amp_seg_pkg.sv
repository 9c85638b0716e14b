// amp_seg_pkg: definitions shared by the checksum engine and the checksum combine of the segment
// unit: CRC-32 constants and the constant functions that build its zero-advance matrices (for
// 2^j bytes, j up to 5 for the engine and up to 31 for the combine, by repeated squaring), the
// matrix-vector product as balanced XOR trees, and the Adler-32 folding and reduction (no
// modulo operator).
// Also the segment index and count widths of the conveyor (up to SEG_MAX = 2 * NUM_CLANES
// segments per job, NUM_CLANES at most SEG_LANES_MAX) and the prime forwarding constants.
// No logic of its own; no latency.
package amp_seg_pkg;

  localparam int unsigned SEG_LANES_MAX = 4;  // largest NUM_CLANES
  localparam int unsigned SEG_MAX_ALL = 2 * SEG_LANES_MAX;  // segments of a job, at most
  localparam int unsigned SEG_IDX_W = $clog2(SEG_MAX_ALL);  // segment index 0 .. 7
  localparam int unsigned SEG_CNT_W = $clog2(SEG_MAX_ALL + 1);  // segment count 0 .. 8

  // Prime forwarding (segment unit page, "Prime forwarding"): an entry holds at most
  // PFWD_MAX_BYTES (clamped to the window), the forwarding length F fits PFWD_LEN_W bits, and a
  // reader still undecided with fewer than PFWD_LEAD bytes of S1 left reads its tail itself.
  localparam int unsigned PFWD_MAX_BYTES = 8192;
  localparam int unsigned PFWD_LEN_W = $clog2(PFWD_MAX_BYTES + 1);  // F: 0 .. 8192
  localparam int unsigned PFWD_LEAD = 4096;

  // Segment split (compression page, "Segment split"). Count rows (A, B, n), tried in order: the
  // first row with N >= A * SEG_MIN + B * p gives n, none gives 1. Requested count r = 4 uses
  // the rows of 4, r = 2 and 3 the rows of 2, r = 1 is always whole. Both configurations.
  localparam int unsigned SEG_ROWS4 = 6;
  localparam int unsigned SEG_ROWS2 = 3;
  localparam int unsigned SEG_ROW4_A[SEG_ROWS4] = '{19, 12, 11, 5, 4, 2};
  localparam int unsigned SEG_ROW4_B[SEG_ROWS4] = '{4, 7, 7, 2, 2, 1};
  localparam int unsigned SEG_ROW4_N[SEG_ROWS4] = '{8, 6, 5, 4, 3, 2};
  localparam int unsigned SEG_ROW2_A[SEG_ROWS2] = '{5, 4, 2};
  localparam int unsigned SEG_ROW2_B[SEG_ROWS2] = '{2, 2, 1};
  localparam int unsigned SEG_ROW2_N[SEG_ROWS2] = '{4, 3, 2};
  // Work weights w[n][k] in 1/2^WGT_SHIFT of T = N + (n - 1) * p; a row sums to 2^WGT_SHIFT
  // (the last segment takes the rest). Rows 0, 1 and 7 are never selected.
  localparam int unsigned WGT_SHIFT = 10;
  localparam int unsigned WGT_W = 10;
  localparam int unsigned SEG_WGT[SEG_MAX_ALL+1][SEG_MAX_ALL] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0},
      '{1024, 0, 0, 0, 0, 0, 0, 0},
      '{512, 512, 0, 0, 0, 0, 0, 0},
      '{280, 330, 414, 0, 0, 0, 0, 0},
      '{205, 236, 271, 312, 0, 0, 0, 0},
      '{186, 213, 244, 279, 102, 0, 0, 0},
      '{126, 194, 217, 250, 147, 90, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0, 0},
      '{109, 130, 118, 197, 106, 138, 143, 83}
  };

  // Weight of segment k of n (a mux of constants).
  function automatic logic [WGT_W-1:0] seg_weight(input logic [SEG_CNT_W-1:0] n,
                                                  input logic [SEG_IDX_W-1:0] k);
    logic [WGT_W-1:0] w;
    w = '0;
    for (int unsigned i = 0; i <= SEG_MAX_ALL; i++) begin
      for (int unsigned j = 0; j < SEG_MAX_ALL; j++) begin
        if (n == SEG_CNT_W'(i) && k == SEG_IDX_W'(j)) begin
          w = WGT_W'(SEG_WGT[i][j]);
        end
      end
    end
    return w;
  endfunction

  // Sum of the weights of each row (elaboration checks).
  function automatic int unsigned seg_weight_sum(input logic [SEG_CNT_W-1:0] n);
    int unsigned sum;
    sum = 0;
    for (int unsigned j = 0; j < SEG_MAX_ALL; j++) begin
      sum += SEG_WGT[n][j];
    end
    return sum;
  endfunction

  localparam int unsigned CKS_LG_MAX = 5;  // log2 of the largest beat (32 bytes)
  localparam int unsigned ADLER_A_W = 17;  // folded Adler sums, below 2^17
  localparam int unsigned ADLER_X_W = 24;  // unfolded Adler sums, below 2^24
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;  // CRC-32, reflected
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [16:0] ADLER_BASE = 17'd65521;

  typedef logic [31:0][31:0] crc_mat_t;  // rows: output bit r = XOR of (row r & input)

  // One bit of the reflected CRC register with a zero data bit.
  function automatic logic [31:0] crc_zero_bit(input logic [31:0] c);
    return (c >> 1) ^ (c[0] ? CRC_POLY : 32'h0);
  endfunction

  // Matrix j advances the register by 2^j zero bytes, for j = 0 .. CKS_LG_MAX.
  function automatic crc_mat_t [CKS_LG_MAX:0] crc_zero_mats();
    crc_mat_t    [CKS_LG_MAX:0] m;
    logic        [        31:0] c;
    int unsigned                steps;
    m = '0;
    for (int unsigned j = 0; j <= CKS_LG_MAX; j++) begin
      steps = 8 * (1 << j);
      for (int unsigned i = 0; i < 32; i++) begin
        c = 32'h1 << i;
        for (int unsigned t = 0; t < steps; t++) begin
          c = crc_zero_bit(c);
        end
        for (int unsigned r = 0; r < 32; r++) begin
          m[j][r][i] = c[r];
        end
      end
    end
    return m;
  endfunction

  function automatic logic [31:0] crc_mul(input crc_mat_t m, input logic [31:0] v);
    logic [31:0] r;
    for (int unsigned i = 0; i < 32; i++) begin
      r[i] = ^(m[i] & v);
    end
    return r;
  endfunction

  localparam int unsigned CRC_POW_N = 32;  // zero-advance powers 2^0 .. 2^31 bytes

  // Matrix j advances the register by 2^j zero bytes, j = 0 .. 31: matrix 0 by eight zero bits,
  // each next one the square of the previous (column i of the square is M(M(e_i))).
  function automatic crc_mat_t [CRC_POW_N-1:0] crc_zero_pows();
    crc_mat_t [CRC_POW_N-1:0] m;
    logic     [         31:0] c;
    for (int unsigned i = 0; i < 32; i++) begin
      c = 32'h1 << i;
      for (int unsigned t = 0; t < 8; t++) begin
        c = crc_zero_bit(c);
      end
      for (int unsigned r = 0; r < 32; r++) begin
        m[0][r][i] = c[r];
      end
    end
    for (int unsigned j = 1; j < CRC_POW_N; j++) begin
      for (int unsigned i = 0; i < 32; i++) begin
        c = crc_mul(m[j-1], crc_mul(m[j-1], 32'h1 << i));
        for (int unsigned r = 0; r < 32; r++) begin
          m[j][r][i] = c[r];
        end
      end
    end
    return m;
  endfunction

  // x = hi * 2^16 + lo of a 32-bit value is congruent to lo + 15 * hi, below 2^21.
  function automatic logic [20:0] adler_fold32(input logic [31:0] x);
    logic [20:0] hi;
    hi = 21'(x[31:16]);
    return 21'(x[15:0]) + (hi << 4) - hi;
  endfunction

  // Second fold of a value below 2^21: below 65536 + 15 * 31, so one conditional subtraction
  // reduces it.
  function automatic logic [ADLER_A_W-1:0] adler_fold21(input logic [20:0] x);
    logic [ADLER_A_W-1:0] hi;
    hi = ADLER_A_W'(x[20:16]);
    return ADLER_A_W'(x[15:0]) + (hi << 4) - hi;
  endfunction

  // x = hi * 2^16 + lo is congruent to lo + 15 * hi; below 2^17 for x below 2^24.
  function automatic logic [ADLER_A_W-1:0] adler_fold(input logic [ADLER_X_W-1:0] x);
    logic [ADLER_A_W-1:0] hi;
    hi = ADLER_A_W'(x[ADLER_X_W-1:16]);
    return ADLER_A_W'(x[15:0]) + (hi << 4) - hi;
  endfunction

  // One conditional subtraction: exact for values below 2 * 65521.
  function automatic logic [15:0] adler_reduce(input logic [ADLER_A_W-1:0] x);
    return (x >= ADLER_BASE) ? 16'(x - ADLER_BASE) : x[15:0];
  endfunction

endpackage : amp_seg_pkg
