// amp_seg_pkg: definitions shared by the checksum engine of the segment unit: CRC-32 constants
// and the constant functions that build its zero-advance matrices, the matrix-vector product as
// balanced XOR trees, and the Adler-32 folding and reduction (no modulo operator).
// No logic of its own; no latency.
package amp_seg_pkg;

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
