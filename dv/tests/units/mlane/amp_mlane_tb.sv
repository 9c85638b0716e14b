// amp_mlane_tb: unit test wrapper of the match lane (amp_mlane) for the cocotb bench.
// Instantiates the segment, byte-stream and token interfaces and the DUT and exposes them as
// flat ports: the segment command as one packed seg_cmd_t vector, the byte beat as
// 2 * CLANE_BYTES bytes (byte k at bits [8k+7:8k]), the token beat as CLANE_BYTES token_t words
// (slot k at bits [24k+23:24k]). The event outputs (8-bit counts per cycle), level best's
// nice and good lengths and the debug read ports (hash table and history, amp_dbgrd_if
// signals as flat ports) pass through.
// No logic of its own: every signal is a wire between the flat ports and the interfaces, so the
// wrapper adds no latency and no handshake of its own. Assertions start disabled and are enabled
// at the first clock edge that samples reset low: with random initial state the simulator's
// first evaluation can see a rising clock edge with a random rst_ni and random state, before the
// bench drives reset.
module amp_mlane_tb
  import amp_pkg::*;
#(
  parameter int unsigned CLANE_BYTES  = SRV_CLANE_BYTES,
  parameter int unsigned HASH_BANKS   = SRV_HASH_BANKS,
  parameter int unsigned HASH_BUCKETS = SRV_HASH_BUCKETS,
  parameter int unsigned CWIN_BYTES   = SRV_CWIN_BYTES
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Segment command
  input  logic                               seg_valid_i,
  output logic                               seg_ready_o,
  input  logic [       $bits(seg_cmd_t)-1:0] seg_cmd_i,
  // Input bytes
  input  logic                               in_valid_i,
  output logic                               in_ready_o,
  input  logic [        2*CLANE_BYTES*8-1:0] in_data_i,
  input  logic [$clog2(2*CLANE_BYTES+1)-1:0] in_nbytes_i,
  input  logic                               in_last_i,
  // Tokens
  output logic                               tok_valid_o,
  input  logic                               tok_ready_i,
  output logic [    CLANE_BYTES*TOKEN_W-1:0] tok_data_o,
  output logic [$clog2(CLANE_BYTES + 1)-1:0] tok_count_o,
  output logic                               tok_eob_o,
  output logic                               tok_last_o,
  // Events
  output logic [                        7:0] evt_drop_o,
  output logic [                        7:0] evt_lit_o,
  output logic [                        7:0] evt_match_o,
  output logic [                        7:0] evt_chain_o,
  // Level best lengths (BEST_NICE.NICE_LEN, BEST_GOOD.GOOD_LEN)
  input  logic [                        8:0] best_nice_i,
  input  logic [                        8:0] best_good_i,
  // Debug read of the hash table
  input  logic                               hash_req_valid_i,
  output logic                               hash_req_ready_o,
  input  logic [             DBG_ADDR_W-1:0] hash_req_addr_i,
  output logic                               hash_rsp_valid_o,
  output logic [             DBG_DATA_W-1:0] hash_rsp_data_o,
  output logic                               hash_rsp_err_o,
  // Debug read of the history
  input  logic                               chist_req_valid_i,
  output logic                               chist_req_ready_o,
  input  logic [             DBG_ADDR_W-1:0] chist_req_addr_i,
  output logic                               chist_rsp_valid_o,
  output logic [             DBG_DATA_W-1:0] chist_rsp_data_o,
  output logic                               chist_rsp_err_o
);

  initial $assertoff;

  always @(posedge clk_i) begin
    if (!rst_ni) $asserton;
  end

  amp_seg_if seg_if (.clk_i(clk_i));
  amp_bs_if #(.DATA_BYTES(2 * CLANE_BYTES)) bytes_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(CLANE_BYTES)) tok_if (.clk_i(clk_i));
  amp_dbgrd_if hash_if (.clk_i(clk_i));
  amp_dbgrd_if chist_if (.clk_i(clk_i));

  assign seg_if.valid = seg_valid_i;
  assign seg_if.cmd = seg_cmd_t'(seg_cmd_i);
  assign seg_ready_o = seg_if.ready;

  assign bytes_if.valid = in_valid_i;
  assign bytes_if.data = in_data_i;
  assign bytes_if.nbytes = in_nbytes_i;
  assign bytes_if.last = in_last_i;
  assign in_ready_o = bytes_if.ready;

  assign tok_valid_o = tok_if.valid;
  assign tok_if.ready = tok_ready_i;
  assign tok_data_o = tok_if.tok;
  assign tok_count_o = tok_if.count;
  assign tok_eob_o = tok_if.eob;
  assign tok_last_o = tok_if.last;

  assign hash_if.req_valid = hash_req_valid_i;
  assign hash_if.req_addr = hash_req_addr_i;
  assign hash_req_ready_o = hash_if.req_ready;
  assign hash_rsp_valid_o = hash_if.rsp_valid;
  assign hash_rsp_data_o = hash_if.rsp_data;
  assign hash_rsp_err_o = hash_if.rsp_err;

  assign chist_if.req_valid = chist_req_valid_i;
  assign chist_if.req_addr = chist_req_addr_i;
  assign chist_req_ready_o = chist_if.req_ready;
  assign chist_rsp_valid_o = chist_if.rsp_valid;
  assign chist_rsp_data_o = chist_if.rsp_data;
  assign chist_rsp_err_o = chist_if.rsp_err;

  amp_mlane #(
    .CLANE_BYTES (CLANE_BYTES),
    .HASH_BANKS  (HASH_BANKS),
    .HASH_BUCKETS(HASH_BUCKETS),
    .CWIN_BYTES  (CWIN_BYTES)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seg        (seg_if),
    .bytes_in   (bytes_if),
    .tok        (tok_if),
    .evt_drop_o (evt_drop_o),
    .evt_lit_o  (evt_lit_o),
    .evt_match_o(evt_match_o),
    .evt_chain_o(evt_chain_o),
    .best_nice_i(best_nice_i),
    .best_good_i(best_good_i),
    .dbg_hash   (hash_if),
    .dbg_chist  (chist_if)
  );

endmodule : amp_mlane_tb
