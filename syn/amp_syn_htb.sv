// amp_syn_htb: flat-port top of the Huffman table builder (amp_htb, server parameters) for
// unit-by-unit synthesis (syn/config.mk with AMP_UNIT=htb): the synthesis front end cannot take
// interface ports at the top. For timing only, never simulated: every port is registered once
// (reset included, as the top's reset register per unit does), so that the unit's own paths
// are timed from and to flops, as they are at the top, and not against the I/O budget. The
// boundary registers add one cycle each way and are not a handshake; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_htb
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter  bit          BRINGUP    = 1'b1,
`else
  parameter  bit          BRINGUP    = 1'b0,
`endif
  parameter  int unsigned NUM_CLANES = BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES,
  localparam int unsigned HNB_W      = $clog2(HTB_HDR_W + 1)
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  // Requests and histogram reads (token buffers), per lane
  input  logic [NUM_CLANES-1:0]                               req_valid_i,
  output logic [NUM_CLANES-1:0]                               req_ready_o,
  input  logic [NUM_CLANES-1:0][             1:0]             req_huff_i,
  input  logic [NUM_CLANES-1:0]                               req_first_i,
  input  logic [NUM_CLANES-1:0][   HTB_SRC_W-1:0]             req_src_bytes_i,
  output logic [NUM_CLANES-1:0]                               hist_rd_en_o,
  output logic [NUM_CLANES-1:0][   HTB_IDX_W-1:0]             hist_rd_idx_o,
  input  logic [NUM_CLANES-1:0][   HIST_RD_N-1:0][HIST_W-1:0] hist_rd_data_i,
  output logic [NUM_CLANES-1:0]                               hist_done_o,
  // Results (encoders), per lane
  output logic [NUM_CLANES-1:0]                               res_valid_o,
  input  logic [NUM_CLANES-1:0]                               res_ready_i,
  output logic [NUM_CLANES-1:0][             1:0]             res_btype_o,
  output logic [NUM_CLANES-1:0]                               tbl_valid_o,
  input  logic [NUM_CLANES-1:0]                               tbl_ready_i,
  output logic [NUM_CLANES-1:0][   HTB_IDX_W-1:0]             tbl_sym_o,
  output logic [NUM_CLANES-1:0][MAX_CODE_LEN-1:0]             tbl_code_o,
  output logic [NUM_CLANES-1:0][             3:0]             tbl_len_o,
  output logic [NUM_CLANES-1:0]                               hdr_valid_o,
  input  logic [NUM_CLANES-1:0]                               hdr_ready_i,
  output logic [NUM_CLANES-1:0][   HTB_HDR_W-1:0]             hdr_bits_o,
  output logic [NUM_CLANES-1:0][       HNB_W-1:0]             hdr_nbits_o,
  output logic [NUM_CLANES-1:0]                               hdr_last_o,
  // Event
  output logic                                                evt_block_o
);
  amp_htb_if lane_if[NUM_CLANES] (.clk_i(clk_i));

  logic rst_q;
  logic evt_block;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    always_ff @(posedge clk_i) begin
      lane_if[l].req_valid     <= req_valid_i[l];
      lane_if[l].req_huff      <= req_huff_i[l];
      lane_if[l].req_first     <= req_first_i[l];
      lane_if[l].req_src_bytes <= req_src_bytes_i[l];
      lane_if[l].hist_rd_data  <= hist_rd_data_i[l];
      lane_if[l].res_ready     <= res_ready_i[l];
      lane_if[l].tbl_ready     <= tbl_ready_i[l];
      lane_if[l].hdr_ready     <= hdr_ready_i[l];
    end

    always_ff @(posedge clk_i) begin
      req_ready_o[l]   <= lane_if[l].req_ready;
      hist_rd_en_o[l]  <= lane_if[l].hist_rd_en;
      hist_rd_idx_o[l] <= lane_if[l].hist_rd_idx;
      hist_done_o[l]   <= lane_if[l].hist_done;
      res_valid_o[l]   <= lane_if[l].res_valid;
      res_btype_o[l]   <= lane_if[l].res_btype;
      tbl_valid_o[l]   <= lane_if[l].tbl_valid;
      tbl_sym_o[l]     <= lane_if[l].tbl_sym;
      tbl_code_o[l]    <= lane_if[l].tbl_code;
      tbl_len_o[l]     <= lane_if[l].tbl_len;
      hdr_valid_o[l]   <= lane_if[l].hdr_valid;
      hdr_bits_o[l]    <= lane_if[l].hdr_bits;
      hdr_nbits_o[l]   <= lane_if[l].hdr_nbits;
      hdr_last_o[l]    <= lane_if[l].hdr_last;
    end
  end

  always_ff @(posedge clk_i) begin
    evt_block_o <= evt_block;
  end

  amp_htb #(
    .NUM_CLANES(NUM_CLANES)
  ) u_htb (
    .clk_i      (clk_i),
    .rst_ni     (rst_q),
    .lane       (lane_if),
    .evt_block_o(evt_block)
  );
endmodule : amp_syn_htb
