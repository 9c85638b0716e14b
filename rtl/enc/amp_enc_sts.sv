// amp_enc_sts: write status to segment done. The tags of open streams wait in a two-entry queue
// (pushed at the stream open, in open order), the stream's own flags (re-read error and its
// response, early-stop drop) in a second one (pushed with the stream's final beat); each write
// status pops one of each and loads the done register with the segment's result:
// bytes_produced = sts_bytes; AXI_WR_ERR (SLVERR or DECERR from sts_resp) over AXI_RD_ERR (from
// the re-read response) over OUTPUT_OVERFLOW (OUTPUT_FULL: sts_overflow or a dropped beat) over
// OK; the other fields zero.
// Handshakes: push_i and flag_push_i (no ready: at most two streams are open or waiting);
// sts_valid_i/sts_ready_o; done_valid_o/done_ready_i. sts_ready_o is high while the done
// register is empty and the stream's flags are queued. Latency: done is valid the cycle after
// the status handshake.
module amp_enc_sts
  import amp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // Stream opened (tag of its segment)
  input  logic                    push_i,
  input  logic        [TAG_W-1:0] push_tag_i,
  output logic                    room_o,
  // Stream closed (its final beat sent) with its flags
  input  logic                    flag_push_i,
  input  logic                    flag_rd_err_i,
  input  logic        [      1:0] flag_rd_resp_i,
  input  logic                    flag_drop_i,
  // Write status
  input  logic                    sts_valid_i,
  output logic                    sts_ready_o,
  input  logic        [LEN_W-1:0] sts_bytes_i,
  input  logic                    sts_overflow_i,
  input  logic                    sts_err_i,
  input  logic        [      1:0] sts_resp_i,
  // Segment done
  output logic                    done_valid_o,
  input  logic                    done_ready_i,
  output logic        [TAG_W-1:0] done_tag_o,
  output job_result_t             done_result_o
);
  localparam int unsigned Q_DEPTH = 2;
  localparam int unsigned LVL_W = $clog2(Q_DEPTH + 1);

  logic                    q_push_ready;
  logic                    q_valid;
  logic        [TAG_W-1:0] q_tag;
  logic        [LVL_W-1:0] q_level;
  logic                    f_push_ready;
  logic                    f_valid;
  logic        [      3:0] f_data;
  logic        [LVL_W-1:0] f_level;
  logic                    f_rd_err;
  logic        [      1:0] f_rd_resp;
  logic                    f_drop;
  logic                    sts_fire;
  job_result_t             result_d;

  assign room_o = (q_level < LVL_W'(Q_DEPTH));
  assign sts_ready_o = !done_valid_o && f_valid;
  assign sts_fire = sts_valid_i && sts_ready_o;

  amp_fifo_sync #(
    .WIDTH(TAG_W),
    .DEPTH(Q_DEPTH)
  ) u_tagq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_i),
    .push_ready_o(q_push_ready),
    .push_data_i (push_tag_i),
    .pop_valid_o (q_valid),
    .pop_ready_i (sts_fire),
    .pop_data_o  (q_tag),
    .level_o     (q_level)
  );

  amp_fifo_sync #(
    .WIDTH(4),
    .DEPTH(Q_DEPTH)
  ) u_flagq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(flag_push_i),
    .push_ready_o(f_push_ready),
    .push_data_i ({flag_drop_i, flag_rd_resp_i, flag_rd_err_i}),
    .pop_valid_o (f_valid),
    .pop_ready_i (sts_fire),
    .pop_data_o  (f_data),
    .level_o     (f_level)
  );

  assign {f_drop, f_rd_resp, f_rd_err} = f_data;

  always_comb begin
    result_d                = '0;
    result_d.bytes_produced = sts_bytes_i;
    if (sts_err_i) begin
      result_d.status = ST_AXI_WR_ERR;
      result_d.err    = (sts_resp_i == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
    end else if (f_rd_err) begin
      result_d.status = ST_AXI_RD_ERR;
      result_d.err    = (f_rd_resp == AXI_RESP_DECERR) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
    end else if (sts_overflow_i || f_drop) begin
      result_d.status = ST_OUTPUT_OVERFLOW;
      result_d.err    = ERR_OUTPUT_FULL;
    end else begin
      result_d.status = ST_OK;
      result_d.err    = ERR_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else if (sts_fire) begin
      done_valid_o <= 1'b1;
    end else if (done_ready_i) begin
      done_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sts_fire) begin
      done_tag_o    <= q_tag;
      done_result_o <= result_d;
    end
  end
endmodule : amp_enc_sts
