// amp_ilane_pkg: definitions shared by the submodules of the inflate lane (amp_ilane): lane
// width, bit-buffer and table sizes, the lookup-table entry, the decoder-to-copy-engine command
// and the decoder's end record. No logic; no latency.
package amp_ilane_pkg;
  import amp_pkg::*;

  localparam int unsigned LANE_BYTES = 16;  // bytes per cycle inside the lane
  localparam int unsigned LANE_W = LANE_BYTES * 8;
  localparam int unsigned NB_W = 5;  // byte count of a chunk or beat, 0 .. 16
  localparam int unsigned BB_W = 256;  // bit buffer
  localparam int unsigned BCNT_W = 9;  // valid bits in the bit buffer, 0 .. 256
  localparam int unsigned CONS_W = 8;  // bits consumed per cycle, 0 .. 128
  localparam int unsigned POS_W = 36;  // source bit position (8 * 2^32 bits)
  localparam int unsigned STEP_BITS = 28;  // most bits of one code with its extra bits

  // Lookup tables: first level indexed by the next LL1_BITS / D1_BITS bits, one RAM copy per
  // prefetch candidate; second level for longer codes.
  localparam int unsigned LL1_BITS = 9;
  localparam int unsigned D1_BITS = 6;
  localparam int unsigned L2_DEPTH = 1024;
  localparam int unsigned L2_AW = 10;
  localparam int unsigned NCAND = 4;
  localparam int unsigned CAND_W = 2;
  // Prefetch candidate offsets in bits; entry 0 must be 0 (the read of the current position).
  localparam logic [NCAND-1:0][4:0] CAND_OFS = {5'd9, 5'd8, 5'd7, 5'd0};
  // Distance first-level copies: offset 0 and DCAND_MIN .. DCAND_MIN + NDCAND - 2 (copy k >= 1
  // at offset k + DCAND_MIN - 1). They cover a distance after a length decoded in the same
  // cycle: literal/length candidate offset (0, 7, 8, 9) plus the length's code and extra bits
  // (7 to 13 bits in fixed blocks) is 7 .. 22.
  localparam int unsigned NDCAND = 17;
  localparam int unsigned DCAND_W = 5;
  localparam int unsigned DCAND_MIN = 7;
  localparam int unsigned PAIR_BITS = 32;  // window of a length with its distance

  typedef enum logic [2:0] {
    ENT_LIT  = 3'd0,  // literal byte in val
    ENT_LEN  = 3'd1,  // length base in val, xb extra bits
    ENT_EOB  = 3'd2,  // end of block
    ENT_BAD  = 3'd3,  // symbol that is not allowed (286, 287; distance 30, 31; no code)
    ENT_LINK = 3'd4,  // second level: base in val, xb index bits past the first level
    ENT_DIST = 3'd5   // distance base in val, xb extra bits
  } ent_kind_e;

  typedef struct packed {
    ent_kind_e   kind;
    logic [3:0]  cl;    // code length in bits (first level bits for ENT_LINK)
    logic [3:0]  xb;    // extra bits (second-level index bits for ENT_LINK)
    logic [14:0] val;
  } lut_ent_t;
  localparam int unsigned ENT_W = $bits(lut_ent_t);

  typedef enum logic [1:0] {
    TBL_LL1 = 2'd0,
    TBL_D1  = 2'd1,
    TBL_LL2 = 2'd2,
    TBL_D2  = 2'd3
  } tbl_e;

  // Decoder -> copy engine command. Literal: n bytes in data. Copy: fields in the low bits of
  // data (copy_fields_t). End: the decoder's end record (dec_end_t) is valid.
  typedef enum logic [1:0] {
    CMD_LIT  = 2'd0,
    CMD_COPY = 2'd1,
    CMD_END  = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    logic [POS_W-1:0] off;       // bit offset of the distance symbol
    logic [15:0]      distance;  // 1 .. 32768
    logic [8:0]       len;       // 3 .. 258
  } copy_fields_t;

  typedef struct packed {
    cmd_kind_e         kind;
    logic [NB_W-1:0]   n;
    logic [LANE_W-1:0] data;
  } cmd_t;
  localparam int unsigned CMD_W = $bits(cmd_t);

  // End record of the decoder: its verdict and, for zlib and gzip, the trailer values that the
  // lane compares with the checksum engine's result.
  typedef struct packed {
    logic [7:0]       status;     // status_e of the verdict
    logic [7:0]       err;        // err_e of the verdict
    logic [POS_W-1:0] off;        // bit offset of the verdict
    logic [LEN_W-1:0] consumed;   // bytes consumed
    logic             chk_cks;    // compare cks_exp with the output checksum
    logic [31:0]      cks_exp;
    logic [POS_W-1:0] cks_off;
    logic             chk_isize;  // compare isize_exp with the output length
    logic [31:0]      isize_exp;
    logic [POS_W-1:0] isize_off;
  } dec_end_t;

  // Copy engine beat (copy -> output stage).
  typedef struct packed {
    logic              is_end;
    logic              dist_err;  // end beat: DIST_TOO_FAR
    logic [NB_W-1:0]   n;
    logic [LANE_W-1:0] data;
  } beat_t;

endpackage : amp_ilane_pkg
