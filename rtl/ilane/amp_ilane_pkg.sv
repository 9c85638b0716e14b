// amp_ilane_pkg: definitions shared by the submodules of the inflate lane (amp_ilane): lane
// width, bit-buffer and table sizes, the lookup-table entry, the Deflate length and distance
// tables, the decoder-to-copy-engine command, the decoder's end record and the fields of the
// context record. No logic; no latency.
package amp_ilane_pkg;
  import amp_pkg::*;

  localparam int unsigned LANE_BYTES = 16;  // bytes per cycle inside the lane
  localparam int unsigned LANE_W = LANE_BYTES * 8;
  localparam int unsigned HROW_W = $clog2(IHIST_BYTES / LANE_BYTES);  // history bank row
  localparam int unsigned NB_W = 5;  // byte count of a chunk or beat, 0 .. 16
  localparam int unsigned BB_W = 256;  // bit buffer
  localparam int unsigned BCNT_W = 9;  // valid bits in the bit buffer, 0 .. 256
  localparam int unsigned CONS_W = 8;  // bits consumed per cycle, 0 .. 128
  // Consumption outside the stored-block copy, 0 .. 63 (the late part of the bit buffer's
  // shift; the stored-block copy's whole bytes are the early part, known from registers).
  localparam int unsigned LATE_W = 6;
  localparam int unsigned SBYTE_W = 48;  // stream byte counts kept by the lane
  localparam int unsigned POS_W = SBYTE_W + 3;  // stream bit position
  localparam int unsigned STEP_BITS = 28;  // most bits of one code with its extra bits

  // Lookup tables: first level indexed by the next LL1_BITS / D1_BITS bits; second level for
  // longer codes. The literal/length first level is two halves of LL1_HALF entries (index bit
  // LL1_BITS - 1 selects the half), so that a code shorter than LL1_BITS writes both halves in
  // one cycle and the table fill takes no longer than with LL1_BITS - 1 bits.
  localparam int unsigned LL1_BITS = 10;
  localparam int unsigned LL1_HALF = 2 ** (LL1_BITS - 1);
  localparam int unsigned D1_BITS = 6;
  // Second level: codes longer than the first level, one entry per long code at its rank
  // among the long codes of its table (canonical order).
  localparam int unsigned LL2_DEPTH = 288;
  localparam int unsigned D2_DEPTH = 32;
  localparam int unsigned L2_AW = 9;
  localparam int unsigned D2_AW = $clog2(D2_DEPTH);
  localparam int unsigned MAX_CL = 15;  // longest literal/length or distance code
  localparam int unsigned LL_NLONG = MAX_CL - LL1_BITS;  // long literal/length code lengths
  localparam int unsigned D_NLONG = MAX_CL - D1_BITS;  // long distance code lengths
  // First-level RAM copies read by the symbol values stage: literal/length copy 0 at the step's
  // position, copy 1 at the second literal of a literal pair; one distance copy.
  localparam int unsigned NCAND = 2;
  localparam int unsigned NDCAND = 1;
  localparam int unsigned LOOP_BITS = 48;  // bits a loop step waits for (the longest pair fits)
  localparam int unsigned CMD_DEPTH = 4;  // decoder-to-copy-engine command FIFO
  localparam int unsigned CMDL_W = $clog2(CMD_DEPTH + 1);
  // Loop-table read ports, each at a fixed offset of the registered window, so that no read
  // address depends on another read in the same cycle: literal/length at offsets 0 ..
  // LL1_BITS (a first-level literal code has 1 .. LL1_BITS bits: the second literal of a pair
  // starts at one of them), distance at offsets 0 .. LL1_BITS + LEN_XB_MAX (a first-level
  // length code with its extra bits has at most that many bits: a pair's distance starts there).
  localparam int unsigned LEN_XB_MAX = 5;  // most extra bits of a length code
  localparam int unsigned NLOFS = LL1_BITS + 1;
  localparam int unsigned NDOFS = LL1_BITS + LEN_XB_MAX + 1;
  localparam int unsigned OFS_W = $clog2(NDOFS);  // offset of a second read port
  // The late consumption of a loop step in two parts, for the window's late shift: the code at
  // offset 0 with its extra bits (at most LL1_BITS + LEN_XB_MAX, checked in amp_ilane_loop),
  // then the rest (a pair's second code, a pending distance, or any other step's consumption).
  localparam int unsigned LATE1_W = 4;
  localparam int unsigned LATE2_W = LATE_W;

  // Loop tables (flops, read at any offset of the window in the cycle): for each first-level
  // index the kind of the code and its bits with extra bits; the symbol loop needs no more.
  typedef enum logic [1:0] {
    TK_LIT  = 2'd0,  // literal, t = code length
    TK_LEN  = 2'd1,  // length, t = code length + extra bits
    TK_EOB  = 2'd2,  // end of block, t = code length
    TK_SLOW = 2'd3   // long code (link) or no code: decoded by the single-step path
  } tk_e;

  typedef struct packed {
    tk_e        k;
    logic [4:0] t;
  } tll_t;

  typedef struct packed {
    logic       ok;  // a distance code of the first level
    logic [4:0] t;   // code length + extra bits
  } td_t;

  // Steps of the symbol loop, carried through its value stages.
  typedef enum logic [2:0] {
    SK_NONE,
    SK_LIT1,  // one literal
    SK_LIT2,  // two literals
    SK_PAIR,  // a length with its distance
    SK_LEN,   // a lone length (its distance follows as a step of its own)
    SK_DIST,  // the distance of a lone length
    SK_EOB,   // end of block
    SK_SLOW   // not a loop step: the single-step path decodes it
  } step_e;

  // Place of the block decoder whose state the context record saves.
  typedef enum logic [2:0] {
    SV_HDR,    // stream header
    SV_BHDR,   // block header
    SV_SLEN,   // stored LEN and NLEN
    SV_SCOPY,  // stored payload
    SV_DYN,    // dynamic block header
    SV_HUFF,   // Huffman symbols
    SV_TRL,    // trailer
    SV_END     // the stream has ended
  } sav_src_e;

  // Number of code lengths of a dynamic header (literal/length then distance) and of the
  // code-length alphabet.
  localparam int unsigned NLENS = LITLEN_SYMS + DIST_SYMS;
  localparam int unsigned K_W = 9;  // index of a code length, 0 .. NLENS - 1 (fixed: 0 .. 319)
  localparam int unsigned NCLSYM = 19;
  localparam int unsigned FIX_NLIT = 288;
  localparam int unsigned FIX_NDIST = 32;

  // Length and distance bases and extra bits (RFC 1951, section 3.2.5), index symbol - 257 and
  // distance symbol.
  localparam logic [28:0][8:0] LEN_BASE = {
    9'd258,
    9'd227,
    9'd195,
    9'd163,
    9'd131,
    9'd115,
    9'd99,
    9'd83,
    9'd67,
    9'd59,
    9'd51,
    9'd43,
    9'd35,
    9'd31,
    9'd27,
    9'd23,
    9'd19,
    9'd17,
    9'd15,
    9'd13,
    9'd11,
    9'd10,
    9'd9,
    9'd8,
    9'd7,
    9'd6,
    9'd5,
    9'd4,
    9'd3
  };
  localparam logic [28:0][3:0] LEN_XB = {
    4'd0,
    4'd5,
    4'd5,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd4,
    4'd4,
    4'd3,
    4'd3,
    4'd3,
    4'd3,
    4'd2,
    4'd2,
    4'd2,
    4'd2,
    4'd1,
    4'd1,
    4'd1,
    4'd1,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0,
    4'd0
  };
  localparam logic [29:0][14:0] DIST_BASE = {
    15'd24577,
    15'd16385,
    15'd12289,
    15'd8193,
    15'd6145,
    15'd4097,
    15'd3073,
    15'd2049,
    15'd1537,
    15'd1025,
    15'd769,
    15'd513,
    15'd385,
    15'd257,
    15'd193,
    15'd129,
    15'd97,
    15'd65,
    15'd49,
    15'd33,
    15'd25,
    15'd17,
    15'd13,
    15'd9,
    15'd7,
    15'd5,
    15'd4,
    15'd3,
    15'd2,
    15'd1
  };
  localparam logic [29:0][3:0] DIST_XB = {
    4'd13,
    4'd13,
    4'd12,
    4'd12,
    4'd11,
    4'd11,
    4'd10,
    4'd10,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd3,
    4'd2,
    4'd2,
    4'd1,
    4'd1,
    4'd0,
    4'd0,
    4'd0,
    4'd0
  };

  typedef enum logic [2:0] {
    ENT_LIT  = 3'd0,  // literal byte in val
    ENT_LEN  = 3'd1,  // length base in val, xb extra bits
    ENT_EOB  = 3'd2,  // end of block
    ENT_BAD  = 3'd3,  // symbol that is not allowed (286, 287; distance 30, 31; no code)
    ENT_LINK = 3'd4,  // code longer than the first level: decoded from the second level
    ENT_DIST = 3'd5   // distance base in val, xb extra bits
  } ent_kind_e;

  typedef struct packed {
    ent_kind_e   kind;
    logic [3:0]  cl;    // code length in bits (first level bits for ENT_LINK)
    logic [3:0]  xb;    // extra bits
    logic [14:0] val;
  } lut_ent_t;
  localparam int unsigned ENT_W = $bits(lut_ent_t);

  // Decoder -> copy engine command. Literal: n bytes in data. Copy: fields in the low bits of
  // data (copy_fields_t). End: the decoder's end record (dec_end_t) is valid.
  // CMD_HIST: history bytes of a restored context (written to the history, not output).
  // CMD_SAVE: n history bytes starting distance bytes back (copy_fields_t), read for the context
  // save (not written, not output).
  typedef enum logic [2:0] {
    CMD_LIT  = 3'd0,
    CMD_COPY = 3'd1,
    CMD_END  = 3'd2,
    CMD_HIST = 3'd3,
    CMD_SAVE = 3'd4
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
  // lane compares with the stream's checksum. A suspended job (source ended, not the stream's
  // last job) has status OK and susp set; a stream that ended has ended set.
  typedef struct packed {
    logic [7:0]         status;     // status_e of the verdict
    logic [7:0]         err;        // err_e of the verdict
    logic [POS_W-1:0]   off;        // bit offset of the verdict
    logic [SBYTE_W-1:0] consumed;   // stream bytes up to the end of the job's input
    logic               chk_cks;    // compare cks_exp with the output checksum
    logic [31:0]        cks_exp;
    logic [POS_W-1:0]   cks_off;
    logic               chk_isize;  // compare isize_exp with the output length
    logic [31:0]        isize_exp;
    logic [POS_W-1:0]   isize_off;
    logic               susp;       // stopped at the end of the source; the stream continues
    logic               ended;      // the stream has ended (now or in an earlier job)
  } dec_end_t;

  // Copy engine beat (copy -> output stage, or -> context save when ctx is set).
  typedef struct packed {
    logic              ctx;       // history bytes for the context save
    logic              is_end;
    logic              dist_err;  // end beat: DIST_TOO_FAR
    logic [NB_W-1:0]   n;
    logic [LANE_W-1:0] data;
  } beat_t;

  // Context record (see the record format): phases, sizes and byte offsets.
  typedef enum logic [3:0] {
    PH_STREAM_HDR  = 4'd0,
    PH_BLOCK_HDR   = 4'd1,
    PH_STORED_LEN  = 4'd2,
    PH_STORED_DATA = 4'd3,
    PH_DYN_COUNTS  = 4'd4,
    PH_DYN_CLCODE  = 4'd5,
    PH_DYN_LENS    = 4'd6,
    PH_HUFF        = 4'd7,
    PH_TRAILER     = 4'd8,
    PH_END         = 4'd9
  } phase_e;

  localparam logic [31:0] CTX_MAGIC = 32'h5854_4341;
  localparam logic [7:0] CTX_VERSION = 8'd1;
  localparam int unsigned CTX_FIXED_BYTES = 512;  // control block, code-length tables
  localparam int unsigned CTX_BYTES = CTX_FIXED_BYTES + IHIST_BYTES;
  localparam int unsigned CTX_CL_OFS = 'h60;
  // hdr_state of the zlib DICTID field (context record encoding)
  localparam logic [4:0] HS_ZDICT = 5'd11;
  localparam int unsigned CTX_LEN_OFS = 'h80;

  // Decoder state of the context record (everything but the totals, checksums and history).
  typedef struct packed {
    phase_e                 phase;
    logic                   bfinal;
    logic                   dyn;
    logic                   pend;
    logic [31:0]            residue;
    logic [5:0]             residue_cnt;
    logic [4:0]             hdr_state;
    logic [15:0]            stored_rem;
    logic [8:0]             pend_len;
    logic [8:0]             hlit;
    logic [5:0]             hdist;
    logic [4:0]             hclen;
    logic [8:0]             n_read;
    logic [3:0]             prev_len;
    logic [7:0]             gz_flg;
    logic [15:0]            hdr_cnt;
    logic [31:0]            hdr_crc;
    logic [NCLSYM-1:0][2:0] cl_len;
    // Preset dictionary of the stream: its length in the history (0 without), and its Adler-32
    // while the zlib DICTID is still to be read (the framing parser compares them).
    logic [15:0]            dict_len;
    logic [31:0]            dict_id;
  } ctx_state_t;

endpackage : amp_ilane_pkg
