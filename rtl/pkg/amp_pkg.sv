// amp_pkg: shared definitions of Amphora-CDE.
// Holds the fixed widths, the two shipped configurations, the descriptor and completion record
// formats (bit-exact, little-endian byte order: byte i of a 64-byte record is bits [8i+7:8i]),
// opcodes, formats, levels, Huffman modes, status and error codes, the token format and the
// segment command. Configuration-dependent widths are module parameters; the values of both
// shipped configurations are the SRV_* and BU_* constants below.
// No logic; no latency.
package amp_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 8;  // INCR bursts of at most 8 beats
  localparam int unsigned AXI_4K = 4096;  // no burst crosses a 4 KiB boundary
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned CSR_STRB_W = CSR_DATA_W / 8;
  localparam int unsigned LEN_W = 32;  // byte lengths and capacities
  localparam int unsigned ADDR_W = 64;  // address fields of descriptors and registers
  localparam int unsigned MAX_QUEUES = 64;
  localparam int unsigned QID_W = 6;
  localparam int unsigned RING_IDX_W = 16;  // ring index; rings hold 2^1 .. 2^15 entries
  localparam int unsigned RING_LOG2_MAX = 15;
  localparam int unsigned DCACHE_ENTRIES = 16;  // shared descriptor cache; index = job tag
  localparam int unsigned TAG_W = 4;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CMPL_BYTES = 64;
  localparam int unsigned CMPL_W = CMPL_BYTES * 8;
  localparam int unsigned GATHER_ENTRY_BYTES = 16;
  localparam int unsigned MAX_DISTANCE = 32768;  // Deflate distance limit (RFC 1951)
  localparam int unsigned MIN_MATCH = 3;
  localparam int unsigned MAX_MATCH = 258;
  localparam int unsigned PRIME_MAX = 32768;
  // Largest preset dictionary: the Deflate window.
  localparam int unsigned DICT_MAX = 32768;
  localparam int unsigned STORED_MAX = 65535;  // largest stored block payload
  localparam int unsigned CYCLE_W = 64;

  // ---------------------------------------------------------------------------------------------
  // Configurations: server (module parameter defaults) and bring-up
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SRV_NUM_CLANES = 4;  // compression (match-search) lanes
  localparam int unsigned SRV_CLANE_BYTES = 8;  // input bytes per cycle per lane
  localparam int unsigned SRV_NUM_ILANES = 2;  // inflate lanes
  localparam int unsigned SRV_NUM_QUEUES = 64;
  localparam int unsigned SRV_AXI_DATA_W = 256;
  localparam int unsigned SRV_HASH_BANKS = 16;
  localparam int unsigned SRV_HASH_BUCKETS = 4096;  // buckets per lane, all banks
  localparam int unsigned SRV_CWIN_BYTES = 32768;  // compression window per lane
  localparam int unsigned SRV_TOKBUF_DEPTH = 16384;  // tokens per ping-pong half
  localparam int unsigned SRV_RD_OUTSTANDING = 64;
  localparam int unsigned SRV_WR_OUTSTANDING = 32;
  localparam int unsigned SRV_NUM_COUNTERS = 48;
  localparam int unsigned SRV_TRACE_DEPTH = 512;

  localparam int unsigned BU_NUM_CLANES = 2;
  localparam int unsigned BU_CLANE_BYTES = 4;
  localparam int unsigned BU_NUM_ILANES = 1;
  localparam int unsigned BU_NUM_QUEUES = 4;
  localparam int unsigned BU_AXI_DATA_W = 128;
  localparam int unsigned BU_HASH_BANKS = 4;
  localparam int unsigned BU_HASH_BUCKETS = 512;
  localparam int unsigned BU_CWIN_BYTES = 4096;
  localparam int unsigned BU_TOKBUF_DEPTH = 4096;
  localparam int unsigned BU_RD_OUTSTANDING = 8;
  localparam int unsigned BU_WR_OUTSTANDING = 4;
  localparam int unsigned BU_NUM_COUNTERS = 8;
  localparam int unsigned BU_TRACE_DEPTH = 256;

  localparam int unsigned IHIST_BYTES = 32768;  // inflate history per lane, both configurations

  // ---------------------------------------------------------------------------------------------
  // Descriptor (64 bytes)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_NOP        = 4'd0,
    OP_COMPRESS   = 4'd1,
    OP_DECOMPRESS = 4'd2
  } opcode_e;

  typedef enum logic [1:0] {
    FMT_RAW  = 2'd0,
    FMT_ZLIB = 2'd1,
    FMT_GZIP = 2'd2
  } fmt_e;

  // Format code {fmt_hi, fmt} (formats page, control word): fmt_e in the low two bits; LZ4 block
  // and Zstandard frames are the codes of the next release's formats. 5 to 7 are invalid.
  typedef enum logic [2:0] {
    FMTC_RAW  = 3'd0,
    FMTC_ZLIB = 3'd1,
    FMTC_GZIP = 3'd2,
    FMTC_LZ4  = 3'd3,
    FMTC_ZSTD = 3'd4
  } fmt_code_e;

  typedef enum logic [1:0] {
    LVL_FAST    = 2'd0,  // greedy selection
    LVL_DEFAULT = 2'd1,  // one-position lazy evaluation
    LVL_BEST    = 2'd2   // eight-deep hash chains, two-position lazy evaluation
  } level_e;

  typedef enum logic [1:0] {
    HUFF_FIXED   = 2'd0,
    HUFF_DYNAMIC = 2'd1,
    HUFF_AUTO    = 2'd2
  } huff_e;

  // Lanes field values; any other value is an invalid descriptor.
  localparam logic [2:0] LANES_AUTO = 3'd0;
  localparam logic [2:0] LANES_1 = 3'd1;
  localparam logic [2:0] LANES_2 = 3'd2;
  localparam logic [2:0] LANES_4 = 3'd4;

  // Descriptor word 0 (bytes 0..3). Declared from the most significant bit down.
  typedef struct packed {
    logic [10:0] rsvd_hi;      // [31:21] must be zero
    logic        flag_dict;    // [20] the job names a preset dictionary (dict_addr, dict_len)
    logic        flag_gather;  // [19] src_addr points to a gather list
    logic        flag_irq;     // [18] issue the queue's MSI write after the record
    logic        flag_last;    // [17] last job of a stream (decompress)
    logic        flag_first;   // [16] first job of a stream (decompress)
    logic [1:0]  rsvd_lo;      // [15:14] must be zero
    logic        fmt_hi;       // [13] high bit of the format code (fmt_code_e)
    logic [2:0]  lanes;        // [12:10] LANES_*
    logic [1:0]  huff;         // [9:8] huff_e
    logic [1:0]  level;        // [7:6] level_e
    logic [1:0]  fmt;          // [5:4] fmt_e
    logic [3:0]  opcode;       // [3:0] opcode_e
  } desc_ctrl_t;

  typedef struct packed {
    logic [ADDR_W-1:0] dict_addr;   // bytes 56..63, preset dictionary address (flag_dict)
    logic [15:0]       dict_len;    // bytes 54..55, preset dictionary bytes, 1..DICT_MAX
    logic [15:0]       gather_cnt;  // bytes 52..53, gather list entries
    logic [31:0]       prime;       // bytes 48..51, dictionary prime in bytes (0..32768)
    logic [ADDR_W-1:0] ctx_addr;    // bytes 40..47, context record (stateful decompress)
    logic [ADDR_W-1:0] cmpl_addr;   // bytes 32..39, completion record address
    logic [LEN_W-1:0]  dst_cap;     // bytes 28..31, destination capacity in bytes
    logic [LEN_W-1:0]  src_len;     // bytes 24..27, source length in bytes
    logic [ADDR_W-1:0] dst_addr;    // bytes 16..23
    logic [ADDR_W-1:0] src_addr;    // bytes 8..15
    logic [31:0]       job_id;      // bytes 4..7, returned in the record
    desc_ctrl_t        ctrl;        // bytes 0..3
  } desc_t;

  // Gather list entry (16 bytes).
  typedef struct packed {
    logic [31:0]       rsvd;  // bytes 12..15
    logic [LEN_W-1:0]  len;   // bytes 8..11
    logic [ADDR_W-1:0] addr;  // bytes 0..7
  } gather_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Status and error codes of the completion record
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_OK              = 8'h00,
    ST_INVALID_DESC    = 8'h01,
    ST_UNSUPPORTED     = 8'h02,
    ST_AXI_RD_ERR      = 8'h03,
    ST_AXI_WR_ERR      = 8'h04,
    ST_OUTPUT_OVERFLOW = 8'h05,
    ST_ABORTED         = 8'h06,
    ST_DATA_ERR        = 8'h07
  } status_e;

  typedef enum logic [7:0] {
    ERR_NONE              = 8'h00,
    // ST_INVALID_DESC
    ERR_BAD_OPCODE        = 8'h01,
    ERR_BAD_FORMAT        = 8'h02,
    ERR_BAD_LEVEL         = 8'h03,
    ERR_BAD_HUFF          = 8'h04,
    ERR_BAD_LANES         = 8'h05,
    ERR_BAD_PRIME         = 8'h06,
    ERR_RSVD_NONZERO      = 8'h07,
    ERR_BAD_ADDRESS       = 8'h08,
    ERR_BAD_GATHER        = 8'h09,
    ERR_BAD_DICT          = 8'h0A,
    ERR_DICT_GZIP         = 8'h0B,
    ERR_LZ4_OPTION        = 8'h0C,
    ERR_ZSTD_OPTION       = 8'h0D,
    // ST_UNSUPPORTED
    ERR_UNSUP_HUFF        = 8'h10,
    ERR_UNSUP_DYN_BLOCK   = 8'h11,
    ERR_UNSUP_FDICT       = 8'h12,
    ERR_UNSUP_STATEFUL    = 8'h13,
    ERR_UNSUP_MULTILANE   = 8'h14,
    // ST_AXI_RD_ERR, ST_AXI_WR_ERR
    ERR_AXI_SLVERR        = 8'h20,
    ERR_AXI_DECERR        = 8'h21,
    // ST_OUTPUT_OVERFLOW
    ERR_OUTPUT_FULL       = 8'h28,
    // ST_DATA_ERR (inflate)
    ERR_BAD_BLOCK_TYPE    = 8'h30,
    ERR_BAD_STORED_LEN    = 8'h31,
    ERR_BAD_LITLEN_SYM    = 8'h32,
    ERR_BAD_DIST_SYM      = 8'h33,
    ERR_DIST_TOO_FAR      = 8'h34,
    ERR_BAD_ZLIB_HDR      = 8'h35,
    ERR_BAD_GZIP_HDR      = 8'h36,
    ERR_CHECKSUM_MISMATCH = 8'h37,
    ERR_ISIZE_MISMATCH    = 8'h38,
    ERR_TRUNCATED         = 8'h39,
    ERR_OVERSUBSCRIBED    = 8'h3A,
    ERR_INCOMPLETE_CODE   = 8'h3B,
    ERR_BAD_CODE_LENGTHS  = 8'h3C,
    ERR_GZIP_HCRC         = 8'h3D,
    ERR_DICT_MISSING      = 8'h3E,
    ERR_DICT_MISMATCH     = 8'h3F,
    // ST_ABORTED
    ERR_ABORTED           = 8'h40,
    // ST_DATA_ERR, LZ4 decompress
    ERR_LZ4_OFFSET_ZERO   = 8'h50,
    ERR_LZ4_OFFSET_FAR    = 8'h51,
    ERR_LZ4_TRUNCATED     = 8'h52,
    ERR_LZ4_END_RULE      = 8'h53,
    ERR_LZ4_LENGTH        = 8'h54,
    // ST_DATA_ERR, Zstandard decompress (no Zstandard decoder is built)
    ERR_ZSTD_MAGIC        = 8'h60,
    ERR_ZSTD_RESERVED     = 8'h61,
    ERR_ZSTD_DICT_ID      = 8'h62,
    ERR_ZSTD_WINDOW       = 8'h63,
    ERR_ZSTD_BLOCK_SIZE   = 8'h64,
    ERR_ZSTD_FSE          = 8'h65,
    ERR_ZSTD_HUFFMAN      = 8'h66,
    ERR_ZSTD_BITSTREAM    = 8'h67,
    ERR_ZSTD_OFFSET       = 8'h68,
    ERR_ZSTD_LIT_COUNT    = 8'h69,
    ERR_ZSTD_CONTENT_SIZE = 8'h6A,
    ERR_ZSTD_CHECKSUM     = 8'h6B
  } err_e;

  // ---------------------------------------------------------------------------------------------
  // Completion record (64 bytes)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       done;    // [31] always 1 in a written record
    logic [6:0] rsvd;    // [30:24]
    logic [7:0] qid;     // [23:16]
    logic [7:0] err;     // [15:8]  err_e
    logic [7:0] status;  // [7:0]   status_e
  } cmpl_hdr_t;

  typedef struct packed {
    logic [127:0]          rsvd_hi;         // bytes 48..63, zero
    logic [CYCLE_W-1:0]    end_cycle;       // bytes 40..47, cycle the record write was issued
    logic [CYCLE_W-1:0]    start_cycle;     // bytes 32..39, cycle the descriptor was cached
    logic [63:0]           err_bit_offset;  // bytes 24..31, source bit of the first bad symbol
    logic [15:0]           rsvd_22;         // bytes 22..23, zero
    logic [RING_IDX_W-1:0] desc_index;      // bytes 20..21, ring index of the descriptor
    logic [31:0]           checksum;        // bytes 16..19, of the uncompressed data
    logic [LEN_W-1:0]      bytes_produced;  // bytes 12..15
    logic [LEN_W-1:0]      bytes_consumed;  // bytes 8..11
    logic [31:0]           job_id;          // bytes 4..7
    cmpl_hdr_t             hdr;             // bytes 0..3
  } cmpl_t;

  // Result of a job as a unit reports it to the queue manager.
  typedef struct packed {
    logic [7:0]       status;          // status_e
    logic [7:0]       err;             // err_e
    logic [63:0]      err_bit_offset;
    logic [LEN_W-1:0] bytes_consumed;
    logic [LEN_W-1:0] bytes_produced;
    logic [31:0]      checksum;
  } job_result_t;

  // ---------------------------------------------------------------------------------------------
  // Tokens (selector -> token buffer -> encoder); 24 bits, the token-buffer RAM word
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TOKEN_W = 24;
  typedef struct packed {
    logic        is_match;    // [23] 0: literal, 1: match
    logic [7:0]  lit_or_len;  // [22:15] literal byte, or match length - 3 (0..255)
    logic [14:0] dist_m1;     // [14:0] match distance - 1 (0..32767); zero for a literal
  } token_t;

  // ---------------------------------------------------------------------------------------------
  // Huffman coding: block types, alphabets, table builder interface widths
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BT_STORED  = 2'b00,  // BTYPE values of RFC 1951, section 3.2.3
    BT_FIXED   = 2'b01,
    BT_DYNAMIC = 2'b10
  } btype_e;

  localparam int unsigned LITLEN_SYMS = 286;  // literal/length symbols that occur (0..285)
  localparam int unsigned DIST_SYMS = 30;  // distance symbols that occur (0..29)
  localparam int unsigned CL_SYMS = 19;  // code-length alphabet
  // Order of the code-length code lengths in a dynamic block header (RFC 1951, section 3.2.7):
  // entry k is the code-length symbol whose 3-bit length is the k-th in the stream.
  localparam logic [CL_SYMS-1:0][4:0] CL_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };
  localparam int unsigned HTB_SYMS = LITLEN_SYMS + DIST_SYMS;  // histogram and table index range
  localparam int unsigned HTB_IDX_W = 9;
  localparam int unsigned MAX_CODE_LEN = 15;  // literal/length and distance code length limit
  localparam int unsigned MAX_CL_LEN = 7;  // code-length code length limit
  localparam int unsigned HIST_W = 15;  // histogram counter: up to 16384 tokens + end-of-block
  localparam int unsigned HIST_RD_N = 8;  // counters per histogram read
  localparam int unsigned HTB_SRC_W = 17;  // block source bytes
  localparam int unsigned HTB_HDR_W = 32;  // header bits per beat

  // Segment split of a compress job (compression algorithm page, Segment split)
  localparam int unsigned SEG_MIN = 32768;
  localparam int unsigned SEG_STAGGER_SHIFT = 5;

  // ---------------------------------------------------------------------------------------------
  // Segment command (segment scheduler -> feeder, match lane, token buffer, encoder of a lane)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]           dict_id;     // Adler-32 of the preset dictionary (encoder command)
    logic [AXI_ADDR_W-1:0] dict_addr;   // preset dictionary address (dict)
    logic                  dict;        // the prime is the preset dictionary (segment 0)
    logic [TAG_W-1:0]      tag;         // job tag
    logic [1:0]            fmt;         // fmt_e
    logic [1:0]            level;       // level_e
    logic [1:0]            huff;        // huff_e
    logic                  first_seg;   // segment 0: carries the zlib/gzip header
    logic                  last_seg;    // last segment: final block and trailer
    logic                  gather;      // source is a gather list
    logic [15:0]           gather_cnt;
    logic [ADDR_W-1:0]     src_addr;    // job source (or gather list) address
    logic [LEN_W-1:0]      job_len;     // job source length
    logic [LEN_W-1:0]      seg_start;   // first byte of the segment, job offset
    logic [LEN_W-1:0]      seg_len;     // bytes that produce tokens
    logic [LEN_W-1:0]      prime_len;   // bytes before seg_start entering history only
    logic [ADDR_W-1:0]     dst_addr;    // where this segment's output starts
    logic [LEN_W-1:0]      dst_cap;     // capacity for this segment's output
  } seg_cmd_t;

  // ---------------------------------------------------------------------------------------------
  // Register map (AXI4-Lite byte addresses); see the register map in the specification
  // ---------------------------------------------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CONFIG0 = 16'h0008;
  localparam logic [15:0] REG_CONFIG1 = 16'h000C;
  localparam logic [15:0] REG_CONFIG2 = 16'h0010;
  localparam logic [15:0] REG_CONTROL = 16'h0014;
  localparam logic [15:0] REG_STATUS = 16'h0018;
  localparam logic [15:0] REG_SCRATCH = 16'h001C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_QERR_LO = 16'h0028;
  localparam logic [15:0] REG_QERR_HI = 16'h002C;
  localparam logic [15:0] REG_CYCLE_LO = 16'h0030;
  localparam logic [15:0] REG_CYCLE_HI = 16'h0034;
  localparam logic [15:0] QREG_BASE = 16'h1000;  // queue blocks: QREG_BASE + q * QREG_STRIDE
  localparam logic [15:0] QREG_STRIDE = 16'h0040;
  localparam logic [15:0] QREG_RING_BASE_LO = 16'h00;
  localparam logic [15:0] QREG_RING_BASE_HI = 16'h04;
  localparam logic [15:0] QREG_RING_SIZE = 16'h08;
  localparam logic [15:0] QREG_TAIL = 16'h0C;
  localparam logic [15:0] QREG_HEAD = 16'h10;
  localparam logic [15:0] QREG_CTRL = 16'h14;
  localparam logic [15:0] QREG_STATUS = 16'h18;
  localparam logic [15:0] QREG_MSI_ADDR_LO = 16'h1C;
  localparam logic [15:0] QREG_MSI_ADDR_HI = 16'h20;
  localparam logic [15:0] QREG_MSI_DATA = 16'h24;

  // Queue control and status fields (QCTRL, QSTATUS)
  localparam int unsigned QCTRL_ENABLE = 0;
  localparam int unsigned QCTRL_MSI_ENABLE = 1;
  localparam int unsigned QCTRL_CLASS = 4;  // 1: high-priority class
  localparam int unsigned QCTRL_WEIGHT_LO = 8;  // [11:8] weighted round robin: WEIGHT + 1 grants
  localparam int unsigned QCTRL_WEIGHT_W = 4;
  localparam int unsigned QCTRL_DRAIN = 16;
  localparam int unsigned QCTRL_ABORT = 17;
  localparam int unsigned QSTATUS_ERROR = 0;
  localparam int unsigned QSTATUS_BUSY = 8;
  localparam int unsigned QSTATUS_EMPTY = 9;
  localparam int unsigned QSTATUS_DRAINED = 10;

  // Debug and performance block (amp_dbg): DBG_BASE + offset
  localparam logic [15:0] DBG_BASE = 16'h2000;
  localparam logic [15:0] DBG_WINDOW = 16'h1000;  // 0x2000 .. 0x2FFF
  localparam logic [15:0] DREG_PERF_CTRL = 16'h000;
  localparam logic [15:0] DREG_PERF_INFO = 16'h004;
  localparam logic [15:0] DREG_PERF_OVF_LO = 16'h008;
  localparam logic [15:0] DREG_PERF_OVF_HI = 16'h00C;
  localparam logic [15:0] DREG_JTRACE_BASE_LO = 16'h020;
  localparam logic [15:0] DREG_JTRACE_BASE_HI = 16'h024;
  localparam logic [15:0] DREG_JTRACE_SIZE = 16'h028;
  localparam logic [15:0] DREG_JTRACE_HEAD = 16'h02C;
  localparam logic [15:0] DREG_JTRACE_CTRL = 16'h030;
  localparam logic [15:0] DREG_JTRACE_DROPS = 16'h034;
  localparam logic [15:0] DREG_TRACE_CTRL = 16'h040;
  localparam logic [15:0] DREG_TRACE_TRIG = 16'h044;
  localparam logic [15:0] DREG_TRACE_TRIG_ID = 16'h048;
  localparam logic [15:0] DREG_TRACE_POST = 16'h04C;
  localparam logic [15:0] DREG_TRACE_STATUS = 16'h050;
  localparam logic [15:0] DREG_TRACE_RD_IDX = 16'h054;
  localparam logic [15:0] DREG_TRACE_RD_LO = 16'h058;
  localparam logic [15:0] DREG_TRACE_RD_HI = 16'h05C;
  localparam logic [15:0] DREG_DBG_HALT = 16'h060;
  localparam logic [15:0] DREG_DBG_STEP = 16'h064;
  localparam logic [15:0] DREG_DBG_STATUS = 16'h068;
  localparam logic [15:0] DREG_DBG_RD_SEL = 16'h070;
  localparam logic [15:0] DREG_DBG_RD_ADDR = 16'h074;
  localparam logic [15:0] DREG_DBG_RD_CTRL = 16'h078;
  localparam logic [15:0] DREG_DBG_RD_DATA_LO = 16'h080;
  localparam logic [15:0] DREG_DBG_RD_DATA_HI = 16'h084;
  localparam logic [15:0] DREG_PERF_SEL = 16'h400;  // + 4 * n
  localparam logic [15:0] DREG_PERF_CNT = 16'h800;  // + 8 * n: LO, + 8 * n + 4: HI

  // Performance event select (PERF_SEL[n][7:0]): kind in [7:3], instance in [2:0]
  // (lane, port or bin; see the register map, "Performance events").
  localparam int unsigned EVT_SEL_W = 8;
  localparam int unsigned EVT_INST_W = 3;
  typedef enum logic [4:0] {
    EVK_NONE           = 5'd0,
    EVK_CYCLES         = 5'd1,
    EVK_CL_BYTES_IN    = 5'd2,
    EVK_CL_BYTES_OUT   = 5'd3,
    EVK_LIT_TOKENS     = 5'd4,
    EVK_MATCH_TOKENS   = 5'd5,
    EVK_MATCH_LEN_BIN  = 5'd6,
    EVK_HASH_BANK_DROP = 5'd7,
    EVK_STALL_FEED     = 5'd8,
    EVK_STALL_ENC_OUT  = 5'd9,
    EVK_STALL_HTB      = 5'd10,
    EVK_STALL_WR       = 5'd11,
    EVK_IL_BYTES_IN    = 5'd12,
    EVK_IL_BYTES_OUT   = 5'd13,
    EVK_STALL_IL_IN    = 5'd14,
    EVK_STALL_IL_OUT   = 5'd15,
    EVK_RD_LAT_BIN     = 5'd16,
    EVK_RD_BURSTS      = 5'd17,
    EVK_WR_BURSTS      = 5'd18,
    EVK_JOBS_DONE      = 5'd19,
    EVK_ERRORS         = 5'd20,
    EVK_HTB_TABLES     = 5'd21,
    EVK_CHAIN_DEPTH    = 5'd22   // level best: chain candidates compared, per lane
  } evt_kind_e;

  // Debug read targets (DBG_RD_SEL.TARGET)
  typedef enum logic [3:0] {
    DRT_HASH  = 4'd0,  // match lane hash table bucket
    DRT_HIST  = 4'd1,  // token buffer histogram counter
    DRT_CODE  = 4'd2,  // encoder dynamic code table entry
    DRT_CHIST = 4'd3,  // match lane history, 8 bytes
    DRT_IHIST = 4'd4   // inflate lane history, 8 bytes
  } dbg_target_e;
  localparam int unsigned DBG_ADDR_W = 20;
  localparam int unsigned DBG_DATA_W = 64;

  // Halt modes (DBG_HALT.MODE)
  typedef enum logic [1:0] {
    HALT_RUN   = 2'd0,
    HALT_JOB   = 2'd1,
    HALT_BLOCK = 2'd2
  } halt_mode_e;

  // On-chip event trace entry types (bits [31:28] of an entry)
  typedef enum logic [3:0] {
    TEV_JOB_CACHED   = 4'd0,
    TEV_JOB_DISPATCH = 4'd1,
    TEV_LANE_START   = 4'd2,
    TEV_LANE_DONE    = 4'd3,
    TEV_JOB_DONE     = 4'd4,
    TEV_RECORD       = 4'd5
  } trace_evt_e;

  localparam int unsigned JTRACE_REC_BYTES = 64;  // per-job trace record in host memory

  localparam logic [31:0] AMP_ID_VALUE = 32'h414D_5043;  // "AMPC"
  localparam logic [31:0] AMP_VERSION_VALUE = 32'h0001_0000;

  // IRQ_STATUS / IRQ_ENABLE bits
  localparam int unsigned IRQ_QUEUE_ERROR = 0;
  localparam int unsigned IRQ_COUNTER_OVF = 1;
  localparam int unsigned IRQ_W = 2;

  // Queue error causes (QSTATUS.cause)
  typedef enum logic [2:0] {
    QERR_NONE      = 3'd0,
    QERR_FETCH_SLV = 3'd1,
    QERR_FETCH_DEC = 3'd2,
    QERR_RECORD_WR = 3'd3,
    QERR_MSI_WR    = 3'd4
  } qerr_e;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

endpackage : amp_pkg
