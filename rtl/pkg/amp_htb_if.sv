// amp_htb_if: one compression lane's port of the shared Huffman table builder.
// Three parties: the lane's token buffer (modport tb), the builder (htb) and the lane's encoder
// (enc). Per lane, requests are served and their results delivered in request order.
// Request (tb -> htb, valid/ready): a block closed in the token buffer; its histogram stays
// readable and unchanged from the request handshake until the builder pulses hist_done; reads
// address the oldest taken request whose hist_done has not been pulsed.
// Histogram read (htb -> tb): hist_rd_en with hist_rd_idx (a multiple of HIST_RD_N) returns
// counters idx .. idx+HIST_RD_N-1 on hist_rd_data in the next cycle; index s < 286 is
// literal/length symbol s, index 286 + d is distance symbol d, indices >= 316 read zero. The
// end-of-block symbol's count includes the block's one end-of-block.
// Result (htb -> enc), in order for each request: one res beat (valid/ready) with the block type;
// for a dynamic block it is followed by HTB_SYMS tbl beats (valid/ready), symbols 0 .. 315 in
// order with their canonical code (most significant code bit in bit len-1) and length (0 for an
// unused symbol), then hdr beats (valid/ready) carrying the block header after BTYPE: HLIT,
// HDIST, HCLEN, the code-length code lengths and the run-length coded code lengths with their
// extra bits, in stream order, least significant bit first, hdr_last on the final beat.
// Table credit: the token buffer keeps at most two of the lane's blocks between their request
// handshake and their release (the first token handshake after the block's end-of-block beat);
// the encoder takes no token beat after an end-of-block beat until that block has given back its
// table half and block-type entry, so res, tbl and hdr beats are taken when presented.
interface amp_htb_if
  import amp_pkg::*;
(
  input logic clk_i
);
  // Request
  logic req_valid;
  logic req_ready;
  logic [1:0] req_huff;  // HUFF_DYNAMIC or HUFF_AUTO
  logic req_first;  // first block of a segment (pos = 0)
  logic [HTB_SRC_W-1:0] req_src_bytes;  // source bytes of the block, 1..65535
  // Histogram read
  logic hist_rd_en;
  logic [HTB_IDX_W-1:0] hist_rd_idx;
  logic [HIST_RD_N-1:0][HIST_W-1:0] hist_rd_data;
  logic hist_done;  // pulse: the histogram is no longer needed
  // Result: block type
  logic res_valid;
  logic res_ready;
  logic [1:0] res_btype;  // btype_e
  // Result: code table of a dynamic block
  logic tbl_valid;
  logic tbl_ready;
  logic [HTB_IDX_W-1:0] tbl_sym;  // 0 .. 315, as hist_rd_idx
  logic [MAX_CODE_LEN-1:0] tbl_code;
  logic [3:0] tbl_len;
  // Result: header bits of a dynamic block
  logic hdr_valid;
  logic hdr_ready;
  logic [HTB_HDR_W-1:0] hdr_bits;
  logic [$clog2(HTB_HDR_W+1)-1:0] hdr_nbits;  // 1 .. HTB_HDR_W
  logic hdr_last;

  modport tb(
      output req_valid,
      input req_ready,
      output req_huff,
      output req_first,
      output req_src_bytes,
      input hist_rd_en,
      input hist_rd_idx,
      output hist_rd_data,
      input hist_done
  );

  modport htb(
      input req_valid,
      output req_ready,
      input req_huff,
      input req_first,
      input req_src_bytes,
      output hist_rd_en,
      output hist_rd_idx,
      input hist_rd_data,
      output hist_done,
      output res_valid,
      input res_ready,
      output res_btype,
      output tbl_valid,
      input tbl_ready,
      output tbl_sym,
      output tbl_code,
      output tbl_len,
      output hdr_valid,
      input hdr_ready,
      output hdr_bits,
      output hdr_nbits,
      output hdr_last
  );

  modport enc(
      input res_valid,
      output res_ready,
      input res_btype,
      input tbl_valid,
      output tbl_ready,
      input tbl_sym,
      input tbl_code,
      input tbl_len,
      input hdr_valid,
      output hdr_ready,
      input hdr_bits,
      input hdr_nbits,
      input hdr_last
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_huff,
      input req_first,
      input req_src_bytes,
      input hist_rd_en,
      input hist_rd_idx,
      input hist_rd_data,
      input hist_done,
      input res_valid,
      input res_ready,
      input res_btype,
      input tbl_valid,
      input tbl_ready,
      input tbl_sym,
      input tbl_code,
      input tbl_len,
      input hdr_valid,
      input hdr_ready,
      input hdr_bits,
      input hdr_nbits,
      input hdr_last
  );
endinterface : amp_htb_if
