// amp_syn_mlane: flat-port top of one match-search lane (amp_mlane, server parameters) for
// unit-by-unit synthesis (syn/config.mk with AMP_UNIT=mlane): the synthesis front end cannot
// take interface ports at the top. Wires only, no logic, no latency; the ports are the lane's
// interface signals (segment command, byte beats, token beats, events) on one clock.
module amp_syn_mlane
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
  input  logic [          CLANE_BYTES*8-1:0] in_data_i,
  input  logic [$clog2(CLANE_BYTES + 1)-1:0] in_nbytes_i,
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
  output logic [                        7:0] evt_match_o
);
  amp_seg_if seg_if (.clk_i(clk_i));
  amp_bs_if #(.DATA_BYTES(CLANE_BYTES)) bytes_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(CLANE_BYTES)) tok_if (.clk_i(clk_i));

  assign seg_if.valid    = seg_valid_i;
  assign seg_if.cmd      = seg_cmd_t'(seg_cmd_i);
  assign seg_ready_o     = seg_if.ready;

  assign bytes_if.valid  = in_valid_i;
  assign bytes_if.data   = in_data_i;
  assign bytes_if.nbytes = in_nbytes_i;
  assign bytes_if.last   = in_last_i;
  assign in_ready_o      = bytes_if.ready;

  assign tok_valid_o     = tok_if.valid;
  assign tok_if.ready    = tok_ready_i;
  assign tok_data_o      = tok_if.tok;
  assign tok_count_o     = tok_if.count;
  assign tok_eob_o       = tok_if.eob;
  assign tok_last_o      = tok_if.last;

  amp_mlane #(
    .CLANE_BYTES (CLANE_BYTES),
    .HASH_BANKS  (HASH_BANKS),
    .HASH_BUCKETS(HASH_BUCKETS),
    .CWIN_BYTES  (CWIN_BYTES)
  ) u_mlane (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seg        (seg_if),
    .bytes_in   (bytes_if),
    .tok        (tok_if),
    .evt_drop_o (evt_drop_o),
    .evt_lit_o  (evt_lit_o),
    .evt_match_o(evt_match_o)
  );
endmodule : amp_syn_mlane
