// amp_ilane_inbuf: read-return beats of DATA_BYTES bytes to 16-byte chunks for the bit reader.
// Holds one beat; a 32-byte beat gives two chunks (the second only when it has bytes). Bytes at
// and above the valid count are zeroed. An error beat gives one chunk with no bytes, last and
// err. Handshakes: rsp valid/ready in, chunk valid/ready out; rsp_ready_o is high when the held
// beat is empty or its final chunk is taken in this cycle. Latency one cycle; a 32-byte beat
// every second cycle or a 16-byte beat every cycle sustains 16 B/cycle. clr_i empties the
// buffer and keeps rsp_ready_o high (beats of an ended job are dropped). The chunk's data,
// count and flags come from registers loaded when a beat is taken and neither reset nor cleared:
// they hold the last beat's values while ck_valid_o is low, and a user reads them only with it.
module amp_ilane_inbuf
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clr_i,
  // Read return
  input  logic                    rsp_valid_i,
  output logic                    rsp_ready_o,
  input  logic [DATA_BYTES*8-1:0] rsp_data_i,
  input  logic [       CNT_W-1:0] rsp_nbytes_i,
  input  logic                    rsp_last_i,
  input  logic                    rsp_err_i,
  input  logic [             1:0] rsp_resp_i,
  // Chunks
  output logic                    ck_valid_o,
  input  logic                    ck_ready_i,
  output logic [      LANE_W-1:0] ck_data_o,
  output logic [        NB_W-1:0] ck_nbytes_o,
  output logic                    ck_last_o,
  output logic                    ck_err_o,
  output logic [             1:0] ck_resp_o
);
  localparam int unsigned HALVES = DATA_BYTES / LANE_BYTES;

  if ((DATA_BYTES != 16) && (DATA_BYTES != 32)) begin : g_param_check
    $error("amp_ilane_inbuf: DATA_BYTES must be 16 or 32");
  end

  logic                    valid_q;
  logic                    half_q;
  logic [DATA_BYTES*8-1:0] data_q;
  logic [       CNT_W-1:0] nbytes_q;
  logic                    last_q;
  logic                    err_q;
  logic [             1:0] resp_q;
  logic                    final_chunk;
  logic                    ck_fire;
  logic                    take;
  logic [        NB_W-1:0] n_half;
  logic [      LANE_W-1:0] raw_half;

  // Chunk of the held beat
  if (HALVES == 2) begin : g_two
    logic [NB_W-1:0] n_hi;
    assign n_hi = (nbytes_q > CNT_W'(LANE_BYTES)) ? NB_W'(nbytes_q - CNT_W'(LANE_BYTES)) : '0;
    assign final_chunk = half_q | (nbytes_q <= CNT_W'(LANE_BYTES));
    assign n_half = half_q ? n_hi :
        ((nbytes_q > CNT_W'(LANE_BYTES)) ? NB_W'(LANE_BYTES) : NB_W'(nbytes_q));
    assign raw_half = half_q ? data_q[LANE_W+:LANE_W] : data_q[0+:LANE_W];
  end else begin : g_one
    assign final_chunk = 1'b1;
    assign n_half = NB_W'(nbytes_q);
    assign raw_half = data_q[LANE_W-1:0];
  end

  always_comb begin
    for (int unsigned b = 0; b < LANE_BYTES; b++) begin
      ck_data_o[8*b+:8] = (NB_W'(b) < n_half) ? raw_half[8*b+:8] : 8'h00;
    end
  end

  assign ck_valid_o  = valid_q & ~clr_i;
  assign ck_nbytes_o = err_q ? '0 : n_half;
  assign ck_last_o   = last_q & final_chunk;
  assign ck_err_o    = err_q;
  assign ck_resp_o   = resp_q;
  assign ck_fire     = ck_valid_o & ck_ready_i;
  assign rsp_ready_o = ~valid_q | clr_i | (ck_fire & final_chunk);
  assign take        = rsp_valid_i & rsp_ready_o & ~clr_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      half_q  <= 1'b0;
    end else if (clr_i) begin
      valid_q <= 1'b0;
      half_q  <= 1'b0;
    end else if (take) begin
      valid_q <= 1'b1;
      half_q  <= 1'b0;
    end else if (ck_fire) begin
      valid_q <= ~final_chunk;
      half_q  <= ~final_chunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      data_q   <= rsp_data_i;
      nbytes_q <= rsp_nbytes_i;
      last_q   <= rsp_last_i;
      err_q    <= rsp_err_i;
      resp_q   <= rsp_resp_i;
    end
  end
endmodule : amp_ilane_inbuf
