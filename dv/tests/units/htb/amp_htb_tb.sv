// amp_htb_tb: unit test wrapper of the Huffman table builder (amp_htb) for the cocotb bench.
// Instantiates one amp_htb_if per lane and the DUT and exposes every interface signal as a flat
// vector with lane l at the l-th slice: request (tb side), histogram read, and results (enc
// side). No logic of its own: every signal is a wire between the flat ports and the interfaces,
// so the wrapper adds no latency and no handshake. Assertions start disabled and are enabled at
// the first clock edge that samples reset low (random initial state, see the match-lane bench).
module amp_htb_tb
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = SRV_NUM_CLANES,
  localparam int unsigned NB_W       = $clog2(HTB_HDR_W + 1)
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  // Requests (token buffer side)
  input  logic [NUM_CLANES-1:0]                       req_valid_i,
  output logic [NUM_CLANES-1:0]                       req_ready_o,
  input  logic [NUM_CLANES-1:0][                 1:0] req_huff_i,
  input  logic [NUM_CLANES-1:0]                       req_first_i,
  input  logic [NUM_CLANES-1:0][       HTB_SRC_W-1:0] req_src_bytes_i,
  // Histogram reads
  output logic [NUM_CLANES-1:0]                       hist_rd_en_o,
  output logic [NUM_CLANES-1:0][       HTB_IDX_W-1:0] hist_rd_idx_o,
  input  logic [NUM_CLANES-1:0][HIST_RD_N*HIST_W-1:0] hist_rd_data_i,
  output logic [NUM_CLANES-1:0]                       hist_done_o,
  // Results (encoder side)
  output logic [NUM_CLANES-1:0]                       res_valid_o,
  input  logic [NUM_CLANES-1:0]                       res_ready_i,
  output logic [NUM_CLANES-1:0][                 1:0] res_btype_o,
  output logic [NUM_CLANES-1:0]                       tbl_valid_o,
  input  logic [NUM_CLANES-1:0]                       tbl_ready_i,
  output logic [NUM_CLANES-1:0][       HTB_IDX_W-1:0] tbl_sym_o,
  output logic [NUM_CLANES-1:0][    MAX_CODE_LEN-1:0] tbl_code_o,
  output logic [NUM_CLANES-1:0][                 3:0] tbl_len_o,
  output logic [NUM_CLANES-1:0]                       hdr_valid_o,
  input  logic [NUM_CLANES-1:0]                       hdr_ready_i,
  output logic [NUM_CLANES-1:0][       HTB_HDR_W-1:0] hdr_bits_o,
  output logic [NUM_CLANES-1:0][            NB_W-1:0] hdr_nbits_o,
  output logic [NUM_CLANES-1:0]                       hdr_last_o,
  // Event
  output logic                                        evt_block_o
);

  initial $assertoff;

  always @(posedge clk_i) begin
    if (!rst_ni) $asserton;
  end

  amp_htb_if lane_if[NUM_CLANES] (.clk_i(clk_i));

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    assign lane_if[l].req_valid = req_valid_i[l];
    assign req_ready_o[l] = lane_if[l].req_ready;
    assign lane_if[l].req_huff = req_huff_i[l];
    assign lane_if[l].req_first = req_first_i[l];
    assign lane_if[l].req_src_bytes = req_src_bytes_i[l];
    assign hist_rd_en_o[l] = lane_if[l].hist_rd_en;
    assign hist_rd_idx_o[l] = lane_if[l].hist_rd_idx;
    assign lane_if[l].hist_rd_data = hist_rd_data_i[l];
    assign hist_done_o[l] = lane_if[l].hist_done;
    assign res_valid_o[l] = lane_if[l].res_valid;
    assign lane_if[l].res_ready = res_ready_i[l];
    assign res_btype_o[l] = lane_if[l].res_btype;
    assign tbl_valid_o[l] = lane_if[l].tbl_valid;
    assign lane_if[l].tbl_ready = tbl_ready_i[l];
    assign tbl_sym_o[l] = lane_if[l].tbl_sym;
    assign tbl_code_o[l] = lane_if[l].tbl_code;
    assign tbl_len_o[l] = lane_if[l].tbl_len;
    assign hdr_valid_o[l] = lane_if[l].hdr_valid;
    assign lane_if[l].hdr_ready = hdr_ready_i[l];
    assign hdr_bits_o[l] = lane_if[l].hdr_bits;
    assign hdr_nbits_o[l] = lane_if[l].hdr_nbits;
    assign hdr_last_o[l] = lane_if[l].hdr_last;
  end

  amp_htb #(
    .NUM_CLANES(NUM_CLANES)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .lane       (lane_if),
    .evt_block_o(evt_block_o)
  );

endmodule : amp_htb_tb
