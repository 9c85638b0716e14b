// amp_qm_desc_check: descriptor validation of the queue manager.
// All checks are evaluated in parallel; a priority encoder returns the code of the first failing
// check in the specification's order (opcode, reserved fields, address bits 63:48, format, then
// for COMPRESS level, huff, lanes, prime, then the gather list, the preset dictionary: gzip,
// then its length and, for DECOMPRESS, flag_first; last the options of an LZ4 job), or ERR_NONE.
// The format code is {fmt_hi, fmt}: LZ4 (3) is accepted for DECOMPRESS only and Zstandard (4)
// not at all while the lane has no encoder or decoder for them. A NOP checks only its opcode.
// Fields that the opcode does not use are not checked; without flag_dict the dictionary fields
// are reserved.
// Combinational, no handshake; the caller registers the result.
module amp_qm_desc_check
  import amp_pkg::*;
(
  // Descriptor as fetched
  input  desc_t       desc_i,
  // First failing check (err_e), ERR_NONE when the descriptor is valid
  output logic  [7:0] err_o
);
  localparam int unsigned ADDR_HI_W = ADDR_W - AXI_ADDR_W;

  logic is_nop;
  logic is_comp;
  logic is_decomp;
  logic uses_data;
  logic bad_opcode;
  logic bad_rsvd;
  logic bad_address;
  logic bad_format;
  logic bad_level;
  logic bad_huff;
  logic bad_lanes;
  logic bad_prime;
  logic bad_gather;
  logic dict_gzip;
  logic bad_dict;
  logic dict_fields;
  logic addr_hi_data;
  logic addr_hi_ctx;
  logic addr_hi_dict;
  logic [2:0] fmt_code;
  logic is_lz4;
  logic fmt_built;
  logic lz4_option;

  assign is_nop = (desc_i.ctrl.opcode == OP_NOP);
  assign is_comp = (desc_i.ctrl.opcode == OP_COMPRESS);
  assign is_decomp = (desc_i.ctrl.opcode == OP_DECOMPRESS);
  assign uses_data = is_comp | is_decomp;

  // Address bits above the bus width
  assign addr_hi_data = (desc_i.src_addr[ADDR_W-1-:ADDR_HI_W] != '0) |
                        (desc_i.dst_addr[ADDR_W-1-:ADDR_HI_W] != '0) |
                        (desc_i.cmpl_addr[ADDR_W-1-:ADDR_HI_W] != '0);
  assign addr_hi_ctx = (desc_i.ctx_addr[ADDR_W-1-:ADDR_HI_W] != '0);
  assign addr_hi_dict = (desc_i.dict_addr[ADDR_W-1-:ADDR_HI_W] != '0);
  assign dict_fields = (desc_i.dict_len != '0) | (desc_i.dict_addr != '0);

  // Individual checks, each qualified by the opcodes that use the field
  assign bad_opcode = ~(is_nop | is_comp | is_decomp);
  // Without flag_dict the dictionary fields count as reserved.
  assign bad_rsvd = uses_data & ((desc_i.ctrl.rsvd_hi != '0) |
                                 (desc_i.ctrl.rsvd_lo != '0) |
                                 (~desc_i.ctrl.flag_dict & dict_fields));
  assign bad_address = uses_data & (addr_hi_data | (is_decomp & addr_hi_ctx) |
                                    (desc_i.ctrl.flag_dict & addr_hi_dict));
  // Format codes this build decodes or encodes: Deflate formats both ways, LZ4 blocks decompress
  // only (the LZ4 encoder is not built); Zstandard (4) is a legal code without a decoder yet.
  assign fmt_code = {desc_i.ctrl.fmt_hi, desc_i.ctrl.fmt};
  assign is_lz4 = (fmt_code == FMTC_LZ4);
  assign fmt_built = (fmt_code == FMTC_RAW) | (fmt_code == FMTC_ZLIB) | (fmt_code == FMTC_GZIP) |
                     (is_lz4 & is_decomp);
  assign bad_format = uses_data & ~fmt_built;
  assign bad_level = is_comp & (desc_i.ctrl.level > LVL_BEST);
  assign bad_huff = is_comp & (desc_i.ctrl.huff == 2'd3);
  assign bad_lanes = is_comp & (desc_i.ctrl.lanes != LANES_AUTO) &
                     (desc_i.ctrl.lanes != LANES_1) &
                     (desc_i.ctrl.lanes != LANES_2) &
                     (desc_i.ctrl.lanes != LANES_4);
  assign bad_prime = is_comp & (desc_i.prime > 32'(PRIME_MAX));
  assign bad_gather = uses_data & desc_i.ctrl.flag_gather & (desc_i.gather_cnt == '0) &
                      (desc_i.src_len != '0);
  // gzip has no field for a dictionary; a dictionary is 1 .. DICT_MAX bytes and starts a stream.
  assign dict_gzip = uses_data & desc_i.ctrl.flag_dict & (fmt_code == FMTC_GZIP);
  assign bad_dict = uses_data & desc_i.ctrl.flag_dict &
                    ((desc_i.dict_len == '0) | (32'(desc_i.dict_len) > 32'(DICT_MAX)) |
                     (is_decomp & ~desc_i.ctrl.flag_first));
  // An LZ4 job is a whole block: no dictionary, not a stateful stream; a compress job runs whole
  // on one lane with no prime and huff at its default.
  assign lz4_option = uses_data & is_lz4 &
                      (desc_i.ctrl.flag_dict | ~desc_i.ctrl.flag_first | ~desc_i.ctrl.flag_last |
                       (is_comp & (((desc_i.ctrl.lanes != LANES_AUTO) &
                                    (desc_i.ctrl.lanes != LANES_1)) |
                                   (desc_i.prime != '0) | (desc_i.ctrl.huff != HUFF_FIXED))));

  // First failing check in the specified order
  always_comb begin
    err_o = ERR_NONE;
    if (bad_opcode) begin
      err_o = ERR_BAD_OPCODE;
    end else if (bad_rsvd) begin
      err_o = ERR_RSVD_NONZERO;
    end else if (bad_address) begin
      err_o = ERR_BAD_ADDRESS;
    end else if (bad_format) begin
      err_o = ERR_BAD_FORMAT;
    end else if (bad_level) begin
      err_o = ERR_BAD_LEVEL;
    end else if (bad_huff) begin
      err_o = ERR_BAD_HUFF;
    end else if (bad_lanes) begin
      err_o = ERR_BAD_LANES;
    end else if (bad_prime) begin
      err_o = ERR_BAD_PRIME;
    end else if (bad_gather) begin
      err_o = ERR_BAD_GATHER;
    end else if (dict_gzip) begin
      err_o = ERR_DICT_GZIP;
    end else if (bad_dict) begin
      err_o = ERR_BAD_DICT;
    end else if (lz4_option) begin
      err_o = ERR_LZ4_OPTION;
    end
  end
endmodule : amp_qm_desc_check
