// amp_cdc_handshake_chk: checker bound to every amp_cdc_handshake. One transaction in flight
// (the destination never sees a new request while one is pending, the source gets a response
// only while a transaction is in flight, the destination answers only a pending request), and
// the request data stable at the destination while the request is pending. Properties of each
// side are clocked and reset in that side's domain.
// Transaction properties (the SVA twins of the formal proof dv/formal/cdc_handshake.sby), on a
// ghost transaction number (source domain) and the number of the last transaction answered
// (destination domain): src_req_ready only with no transaction open; the destination sees a
// request only for the open transaction before its answer, with that request's data, and holds
// it until it answers; the source gets its response only after the answer, with its data. They
// are checked while neither domain is in reset (both halves are reset together).
module amp_cdc_handshake_chk #(
  parameter int unsigned REQ_W = 32,
  parameter int unsigned RSP_W = 32
) (
  // Source domain
  input logic             src_clk_i,
  input logic             src_rst_ni,
  input logic             src_busy_q,
  input logic             src_req_valid_i,
  input logic             src_req_ready_o,
  input logic [REQ_W-1:0] src_req_data_i,
  input logic             src_rsp_valid_o,
  input logic [RSP_W-1:0] src_rsp_data_o,
  // Destination domain
  input logic             dst_clk_i,
  input logic             dst_rst_ni,
  input logic             dst_pending_q,
  input logic             dst_req_tgl_sync,
  input logic             dst_req_tgl_seen_q,
  input logic             dst_req_valid_o,
  input logic [REQ_W-1:0] dst_req_data_o,
  input logic             dst_rsp_valid_i,
  input logic [RSP_W-1:0] dst_rsp_data_i
);
  a_src_rsp_in_flight :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_rsp_valid_o |-> src_busy_q);

  a_dst_one_in_flight :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    (dst_req_tgl_sync != dst_req_tgl_seen_q) |-> !dst_pending_q);

  a_dst_rsp_pending :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_rsp_valid_i |-> dst_pending_q);

  a_dst_data_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_pending_q && !dst_rsp_valid_i |=> $stable(
      dst_req_data_o
  ));

  // Ghost state. Source: transaction number, open transaction, its request data. Destination:
  // number of the last transaction answered, its response data, the request held and not
  // answered at the last destination edge.
  logic             both_run;
  logic [      1:0] g_txn_q;
  logic             g_open_q;
  logic [REQ_W-1:0] g_req_data_q;
  logic [      1:0] g_ans_q;
  logic [RSP_W-1:0] g_rsp_data_q;
  logic             g_hold_q;

  assign both_run = src_rst_ni && dst_rst_ni;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      g_txn_q  <= '0;
      g_open_q <= 1'b0;
    end else if (src_req_valid_i && src_req_ready_o) begin
      g_txn_q      <= g_txn_q + 1'b1;
      g_open_q     <= 1'b1;
      g_req_data_q <= src_req_data_i;
    end else if (src_rsp_valid_o) begin
      g_open_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      g_ans_q  <= '0;
      g_hold_q <= 1'b0;
    end else begin
      if (dst_req_valid_o && dst_rsp_valid_i) begin
        g_ans_q      <= g_txn_q;
        g_rsp_data_q <= dst_rsp_data_i;
      end
      g_hold_q <= dst_req_valid_o && !dst_rsp_valid_i;
    end
  end

  a_src_ready :
  assert property (@(posedge src_clk_i) disable iff (!both_run) src_req_ready_o == !g_open_q);

  a_src_rsp_answered :
  assert property (@(posedge src_clk_i) disable iff (!both_run)
    src_rsp_valid_o |-> g_open_q && g_ans_q == g_txn_q);

  a_src_rsp_data :
  assert property (@(posedge src_clk_i) disable iff (!both_run)
    src_rsp_valid_o |-> src_rsp_data_o == g_rsp_data_q);

  a_dst_req_open :
  assert property (@(posedge dst_clk_i) disable iff (!both_run)
    dst_req_valid_o |-> g_open_q && g_ans_q != g_txn_q);

  a_dst_req_data :
  assert property (@(posedge dst_clk_i) disable iff (!both_run)
    dst_req_valid_o |-> dst_req_data_o == g_req_data_q);

  a_dst_hold :
  assert property (@(posedge dst_clk_i) disable iff (!both_run) g_hold_q |-> dst_req_valid_o);
endmodule : amp_cdc_handshake_chk
