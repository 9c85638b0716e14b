// amp_fv_cdc_handshake: formal harness of amp_cdc_handshake (SymbiYosys, cdc_handshake.sby,
// multiclock: the two clocks are free inputs, so every ratio and phase of the two domains is
// taken). Written from the cell's header: one transaction in flight, src_req_ready only while
// none is; the destination sees each accepted request once, holds it with the request's data
// until it answers; the source gets exactly one response per request, after the destination's
// answer, with the answer's data. Ghost state: a transaction number (source domain) and the
// number of the last transaction answered (destination domain). Both domains are held in reset
// until each has had a clock edge in reset; no reset after that (the register unit's crossing
// proof, csr_xing.sby, takes resets of one domain alone); each toggle reset is tied to its
// side's reset, as the cell's header asks of a user whose halves are always reset together.
// The synchronizers are taken as ideal (no metastability model). REQ_W = RSP_W = 2.
// Properties (SVA twins in amp_cdc_handshake_chk): f_src_ready, f_dst_req_open, f_dst_req_data,
// f_dst_hold, f_src_rsp_answered, f_src_rsp_data.
module amp_fv_cdc_handshake #(
  parameter int unsigned REQ_W = 2,
  parameter int unsigned RSP_W = 2
) (
  input logic             src_clk_i,
  input logic             src_rst_ni,
  input logic             src_req_valid_i,
  input logic [REQ_W-1:0] src_req_data_i,
  input logic             dst_clk_i,
  input logic             dst_rst_ni,
  input logic             dst_rsp_valid_i,
  input logic [RSP_W-1:0] dst_rsp_data_i
);
  logic             src_req_ready;
  logic             src_rsp_valid;
  logic [RSP_W-1:0] src_rsp_data;
  logic             dst_req_valid;
  logic [REQ_W-1:0] dst_req_data;

  amp_cdc_handshake #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_dut (
    .src_clk_i      (src_clk_i),
    .src_rst_ni     (src_rst_ni),
    .src_tgl_rst_ni (src_rst_ni),
    .src_req_valid_i(src_req_valid_i),
    .src_req_ready_o(src_req_ready),
    .src_req_data_i (src_req_data_i),
    .src_rsp_valid_o(src_rsp_valid),
    .src_rsp_data_o (src_rsp_data),
    .dst_clk_i      (dst_clk_i),
    .dst_rst_ni     (dst_rst_ni),
    .dst_tgl_rst_ni (dst_rst_ni),
    .dst_req_valid_o(dst_req_valid),
    .dst_req_data_o (dst_req_data),
    .dst_rsp_valid_i(dst_rsp_valid_i),
    .dst_rsp_data_i (dst_rsp_data_i)
  );

  // Reset: both domains low until each has had an edge in reset, high afterwards.
  logic f_src_init_q = 1'b1;
  logic f_dst_init_q = 1'b1;
  logic f_init;
  always_ff @(posedge src_clk_i) begin
    f_src_init_q <= 1'b0;
  end
  always_ff @(posedge dst_clk_i) begin
    f_dst_init_q <= 1'b0;
  end
  assign f_init = f_src_init_q || f_dst_init_q;
  always_comb begin
    assume (src_rst_ni == !f_init);
    assume (dst_rst_ni == !f_init);
  end

  // Ghost state. Source: transaction number (advanced at each accepted request), in flight, the
  // request's data. Destination: number of the last transaction answered, the answer's data,
  // the request held but not answered at the last destination edge.
  logic [1:0] g_txn_q;
  logic g_open_q;
  logic [REQ_W-1:0] g_req_data_q;
  logic [1:0] g_ans_q;
  logic [RSP_W-1:0] g_rsp_data_q;
  logic g_hold_q;

  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      g_txn_q  <= '0;
      g_open_q <= 1'b0;
    end else if (src_req_valid_i && src_req_ready) begin
      g_txn_q      <= g_txn_q + 1'b1;
      g_open_q     <= 1'b1;
      g_req_data_q <= src_req_data_i;
    end else if (src_rsp_valid) begin
      g_open_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      g_ans_q  <= '0;
      g_hold_q <= 1'b0;
    end else begin
      if (dst_req_valid && dst_rsp_valid_i) begin
        g_ans_q      <= g_txn_q;
        g_rsp_data_q <= dst_rsp_data_i;
      end
      g_hold_q <= dst_req_valid && !dst_rsp_valid_i;
    end
  end

  always_comb begin
    if (!f_init) begin
      f_src_ready : assert (src_req_ready == !g_open_q);
      f_dst_req_open : assert (!dst_req_valid || (g_open_q && g_ans_q != g_txn_q));
      f_dst_req_data : assert (!dst_req_valid || dst_req_data == g_req_data_q);
      f_dst_hold : assert (!g_hold_q || dst_req_valid);
      f_src_rsp_answered : assert (!src_rsp_valid || (g_open_q && g_ans_q == g_txn_q));
      f_src_rsp_data : assert (!src_rsp_valid || src_rsp_data == g_rsp_data_q);
    end
  end
endmodule : amp_fv_cdc_handshake
