// amp_syn_mlane: flat-port top of one match-search lane (amp_mlane, server parameters) for
// unit-by-unit synthesis (syn/config.mk with AMP_UNIT=mlane): the synthesis front end cannot
// take interface ports at the top. The ports are the lane's interface signals (segment command,
// byte beats of 2 * CLANE_BYTES, token beats, events, debug reads) on one clock. For timing only, never simulated:
// every port is registered once (reset included, as the top's reset register per unit does),
// so that the lane's own paths are timed from and to flops, as they are at the top, and not
// against the I/O budget. The boundary registers add one cycle each way.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_mlane
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned CLANE_BYTES = BRINGUP ? BU_CLANE_BYTES : SRV_CLANE_BYTES,
  parameter int unsigned HASH_BANKS = BRINGUP ? BU_HASH_BANKS : SRV_HASH_BANKS,
  parameter int unsigned HASH_BUCKETS = BRINGUP ? BU_HASH_BUCKETS : SRV_HASH_BUCKETS,
  parameter int unsigned CWIN_BYTES = BRINGUP ? BU_CWIN_BYTES : SRV_CWIN_BYTES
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
  output logic                               tok_cred_o,
  output logic                               tok_last_o,
  // Events
  output logic [                        7:0] evt_drop_o,
  output logic [                        7:0] evt_lit_o,
  output logic [                        7:0] evt_match_o,
  // Debug reads: hash table, history
  input  logic                               hash_req_valid_i,
  output logic                               hash_req_ready_o,
  input  logic [             DBG_ADDR_W-1:0] hash_req_addr_i,
  output logic                               hash_rsp_valid_o,
  output logic [             DBG_DATA_W-1:0] hash_rsp_data_o,
  output logic                               hash_rsp_err_o,
  input  logic                               chist_req_valid_i,
  output logic                               chist_req_ready_o,
  input  logic [             DBG_ADDR_W-1:0] chist_req_addr_i,
  output logic                               chist_rsp_valid_o,
  output logic [             DBG_DATA_W-1:0] chist_rsp_data_o,
  output logic                               chist_rsp_err_o
);
  amp_seg_if seg_if (.clk_i(clk_i));
  amp_bs_if #(.DATA_BYTES(2 * CLANE_BYTES)) bytes_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(CLANE_BYTES)) tok_if (.clk_i(clk_i));
  amp_dbgrd_if hash_if (.clk_i(clk_i));
  amp_dbgrd_if chist_if (.clk_i(clk_i));

  logic       rst_q;
  logic [7:0] evt_drop;
  logic [7:0] evt_lit;
  logic [7:0] evt_match;

  always_ff @(posedge clk_i) begin
    rst_q              <= rst_ni;
    seg_if.valid       <= seg_valid_i;
    seg_if.cmd         <= seg_cmd_t'(seg_cmd_i);
    bytes_if.valid     <= in_valid_i;
    bytes_if.data      <= in_data_i;
    bytes_if.nbytes    <= in_nbytes_i;
    bytes_if.last      <= in_last_i;
    tok_if.ready       <= tok_ready_i;
    hash_if.req_valid  <= hash_req_valid_i;
    hash_if.req_addr   <= hash_req_addr_i;
    chist_if.req_valid <= chist_req_valid_i;
    chist_if.req_addr  <= chist_req_addr_i;
  end

  always_ff @(posedge clk_i) begin
    seg_ready_o       <= seg_if.ready;
    in_ready_o        <= bytes_if.ready;
    tok_valid_o       <= tok_if.valid;
    tok_data_o        <= tok_if.tok;
    tok_count_o       <= tok_if.count;
    tok_eob_o         <= tok_if.eob;
    tok_cred_o        <= tok_if.cred;
    tok_last_o        <= tok_if.last;
    evt_drop_o        <= evt_drop;
    evt_lit_o         <= evt_lit;
    evt_match_o       <= evt_match;
    hash_req_ready_o  <= hash_if.req_ready;
    hash_rsp_valid_o  <= hash_if.rsp_valid;
    hash_rsp_data_o   <= hash_if.rsp_data;
    hash_rsp_err_o    <= hash_if.rsp_err;
    chist_req_ready_o <= chist_if.req_ready;
    chist_rsp_valid_o <= chist_if.rsp_valid;
    chist_rsp_data_o  <= chist_if.rsp_data;
    chist_rsp_err_o   <= chist_if.rsp_err;
  end

  amp_mlane #(
    .CLANE_BYTES (CLANE_BYTES),
    .HASH_BANKS  (HASH_BANKS),
    .HASH_BUCKETS(HASH_BUCKETS),
    .CWIN_BYTES  (CWIN_BYTES)
  ) u_mlane (
    .clk_i      (clk_i),
    .rst_ni     (rst_q),
    .seg        (seg_if),
    .bytes_in   (bytes_if),
    .tok        (tok_if),
    .evt_drop_o (evt_drop),
    .evt_lit_o  (evt_lit),
    .evt_match_o(evt_match),
    .dbg_hash   (hash_if),
    .dbg_chist  (chist_if)
  );
endmodule : amp_syn_mlane
