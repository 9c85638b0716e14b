// amp_cdc_handshake: one request/response transaction across two asynchronous clocks, with
// bundled data and two-phase (toggle) request and acknowledge.
// Source side: src_req_valid/src_req_ready accepts a request (src_req_ready is high only when no
// transaction is in flight); src_rsp_valid pulses once with src_rsp_data when the destination
// has answered. Destination side: dst_req_valid stays high with dst_req_data until the
// destination answers with a dst_rsp_valid pulse and dst_rsp_data.
// The request and response data registers are held stable from the toggle until it has been
// acknowledged, so only the toggles pass through amp_cdc_sync. Latency about 2 destination and
// 2 source cycles each way plus the destination's own latency.
// Resets: src_rst_ni and dst_rst_ni reset each side's state but not the toggle it sends; that
// toggle (src_req_tgl_q, dst_ack_tgl_q) is reset by src_tgl_rst_ni / dst_tgl_rst_ni. A user
// that resets the two halves at different times lowers a side's toggle reset only while the
// other half is held in reset and stays so until it has seen that reset settle, so that the
// other half never takes the toggle's reset for a request or an answer, whatever the latency of
// its synchronizer. A toggle reset must lie within its side's reset; a user whose halves are
// always reset together ties each toggle reset to its side's reset.
module amp_cdc_handshake #(
  parameter int unsigned REQ_W = 32,
  parameter int unsigned RSP_W = 32
) (
  // Source domain
  input  logic             src_clk_i,
  input  logic             src_rst_ni,
  input  logic             src_tgl_rst_ni,
  input  logic             src_req_valid_i,
  output logic             src_req_ready_o,
  input  logic [REQ_W-1:0] src_req_data_i,
  output logic             src_rsp_valid_o,
  output logic [RSP_W-1:0] src_rsp_data_o,
  // Destination domain
  input  logic             dst_clk_i,
  input  logic             dst_rst_ni,
  input  logic             dst_tgl_rst_ni,
  output logic             dst_req_valid_o,
  output logic [REQ_W-1:0] dst_req_data_o,
  input  logic             dst_rsp_valid_i,
  input  logic [RSP_W-1:0] dst_rsp_data_i
);
  // Source side state
  logic             src_req_tgl_q;
  logic             src_busy_q;
  logic [REQ_W-1:0] src_req_data_q;
  logic             src_ack_tgl_sync;
  logic             src_ack_tgl_seen_q;
  logic             src_ack_event;
  logic             src_accept;
  // Destination side state
  logic             dst_req_tgl_sync;
  logic             dst_req_tgl_seen_q;
  logic             dst_pending_q;
  logic             dst_ack_tgl_q;
  logic [RSP_W-1:0] dst_rsp_data_q;
  logic             dst_new_req;
  logic             dst_answer;

  // Source: capture the request, toggle, wait for the acknowledge toggle. Nothing is accepted
  // during the source reset, so the toggle is still while it lasts.
  assign src_req_ready_o = ~src_busy_q;
  assign src_ack_event   = src_ack_tgl_sync ^ src_ack_tgl_seen_q;
  assign src_accept      = src_rst_ni & src_req_valid_i & ~src_busy_q;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_busy_q <= 1'b0;
      src_ack_tgl_seen_q <= 1'b0;
    end else begin
      if (src_accept) begin
        src_busy_q <= 1'b1;
      end else if (src_ack_event) begin
        src_busy_q <= 1'b0;
      end
      src_ack_tgl_seen_q <= src_ack_tgl_sync;
    end
  end

  // The request toggle keeps its value through the source reset until src_tgl_rst_ni.
  always_ff @(posedge src_clk_i) begin
    if (!src_tgl_rst_ni) begin
      src_req_tgl_q <= 1'b0;
    end else if (src_accept) begin
      src_req_tgl_q <= ~src_req_tgl_q;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_req_data_q <= src_req_data_i;
    end
  end

  amp_cdc_sync #(
    .WIDTH(1)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_ack_tgl_q),
    .q_o   (src_ack_tgl_sync)
  );

  // The response register is stable since the destination toggled the acknowledge.
  assign src_rsp_valid_o = src_ack_event;
  assign src_rsp_data_o  = dst_rsp_data_q;

  // Destination: detect the request toggle, hold the request until answered.
  amp_cdc_sync #(
    .WIDTH(1)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_req_tgl_q),
    .q_o   (dst_req_tgl_sync)
  );

  // Nothing is answered during the destination reset, so the toggle is still while it lasts.
  assign dst_new_req = dst_req_tgl_sync != dst_req_tgl_seen_q;
  assign dst_answer  = dst_rst_ni & ~dst_new_req & dst_pending_q & dst_rsp_valid_i;

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_req_tgl_seen_q <= 1'b0;
      dst_pending_q <= 1'b0;
    end else begin
      if (dst_new_req) begin
        dst_req_tgl_seen_q <= dst_req_tgl_sync;
        dst_pending_q <= 1'b1;
      end else if (dst_answer) begin
        dst_pending_q <= 1'b0;
      end
    end
  end

  // The acknowledge toggle keeps its value through the destination reset until dst_tgl_rst_ni.
  always_ff @(posedge dst_clk_i) begin
    if (!dst_tgl_rst_ni) begin
      dst_ack_tgl_q <= 1'b0;
    end else if (dst_answer) begin
      dst_ack_tgl_q <= ~dst_ack_tgl_q;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_answer) begin
      dst_rsp_data_q <= dst_rsp_data_i;
    end
  end

  // The request register is stable since the source toggled the request.
  assign dst_req_valid_o = dst_pending_q;
  assign dst_req_data_o  = src_req_data_q;
endmodule : amp_cdc_handshake
