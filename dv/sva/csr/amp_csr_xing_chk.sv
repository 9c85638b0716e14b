// amp_csr_xing_chk: checker bound to amp_csr, on the register crossing under resets of either
// domain (register unit page, "Resets" and "What happens to an access in flight"). Ghost state:
// every access that enters the crossing gets a number (reg_clk) that no core_clk record holds;
// the register file's last access taken and last answer, with the number they were for, and
// the last access cut (in the crossing and not answered when core_rst_ni is low at a core_clk
// edge) are recorded on core_clk. The ghost state starts from its declared values, runs once
// each domain has been reset and is never reset, so it spans resets of either domain; it reads
// the other domain's ghost state directly.
// The SVA twins of the formal proof dv/formal/csr_xing.sby: the response of an access in the
// crossing comes on its own channel and is SLVERR with RDATA 0 or the register file's answer to
// this access, and SLVERR with RDATA 0 if core_rst_ni cut the access; the register file
// performs only accesses that entered the crossing, each at most once.
module amp_csr_xing_chk
  import amp_pkg::*;
(
  // Register clock domain
  input logic                  reg_clk_i,
  input logic                  reg_rst_ni,
  input logic                  issue,          // an access enters the crossing
  input logic                  issue_we,
  input logic                  s_axil_bvalid,
  input logic [           1:0] s_axil_bresp,
  input logic                  s_axil_rvalid,
  input logic [           1:0] s_axil_rresp,
  input logic [CSR_DATA_W-1:0] s_axil_rdata,
  // Core clock domain
  input logic                  core_clk_i,
  input logic                  core_rst_ni,
  input logic                  take,           // the register file takes an access
  input logic                  answer,         // the register file answers it
  input logic [CSR_DATA_W-1:0] answer_rdata,
  input logic [           1:0] answer_resp
);
  localparam int unsigned ID_W = 3;

  // Each domain has been reset once: before that its state is not defined.
  logic g_reg_up_q = 1'b0;
  logic g_core_up_q = 1'b0;
  logic g_live;
  always_ff @(posedge reg_clk_i) begin
    if (!reg_rst_ni) begin
      g_reg_up_q <= 1'b1;
    end
  end
  always_ff @(posedge core_clk_i) begin
    if (!core_rst_ni) begin
      g_core_up_q <= 1'b1;
    end
  end
  assign g_live = g_reg_up_q && g_core_up_q;

  // Ghost state, reg_clk: number and kind of the last access that entered the crossing, and
  // whether it is still there (no response presented, no reg_rst_ni since).
  logic [ID_W-1:0] g_id_q = '0;
  logic g_issued_q = 1'b0;
  logic g_open_q = 1'b0;
  logic g_we_q = 1'b0;
  // Ghost state, core_clk: the last access taken, the last answer, the last access cut.
  logic g_take_q = 1'b0;
  logic [ID_W-1:0] g_take_id_q = '0;
  logic g_ans_q = 1'b0;
  logic [ID_W-1:0] g_ans_id_q = '0;
  logic [CSR_DATA_W-1:0] g_ans_rdata_q = '0;
  logic [1:0] g_ans_resp_q = '0;
  logic g_cut_q = 1'b0;
  logic [ID_W-1:0] g_cut_id_q = '0;
  logic [ID_W-1:0] g_next_id;
  logic g_answered;
  logic g_rsp;
  logic g_rsp_slverr0;
  logic g_rsp_is_answer;
  logic g_rsp_cut;

  // A fresh number: the first after the last one that no core_clk record holds.
  always_comb begin
    g_next_id = g_id_q + ID_W'(1);
    for (int unsigned i = 1; i <= 4; i++) begin
      if ((g_id_q + ID_W'(i) != g_take_id_q) && (g_id_q + ID_W'(i) != g_ans_id_q) &&
          (g_id_q + ID_W'(i) != g_cut_id_q)) begin
        g_next_id = g_id_q + ID_W'(i);
        break;
      end
    end
  end

  always_ff @(posedge reg_clk_i) begin
    if (g_live && issue) begin
      g_id_q     <= g_next_id;
      g_issued_q <= 1'b1;
      g_we_q     <= issue_we;
    end
    if (!g_live || !reg_rst_ni) begin
      g_open_q <= 1'b0;
    end else if (issue) begin
      g_open_q <= 1'b1;
    end else if (s_axil_bvalid || s_axil_rvalid) begin
      g_open_q <= 1'b0;
    end
  end

  assign g_answered = g_ans_q && (g_ans_id_q == g_id_q);

  always_ff @(posedge core_clk_i) begin
    if (g_live && take) begin
      g_take_q    <= 1'b1;
      g_take_id_q <= g_id_q;
    end
    if (g_live && answer) begin
      g_ans_q       <= 1'b1;
      g_ans_id_q    <= g_take_id_q;
      g_ans_rdata_q <= answer_rdata;
      g_ans_resp_q  <= answer_resp;
    end
    if (g_live && !core_rst_ni && g_open_q && !g_answered) begin
      g_cut_q    <= 1'b1;
      g_cut_id_q <= g_id_q;
    end
  end

  // The response presented for the access in the crossing.
  assign g_rsp = g_open_q && (s_axil_bvalid || s_axil_rvalid);
  assign g_rsp_slverr0 = s_axil_bvalid ? (s_axil_bresp == AXI_RESP_SLVERR) :
      (s_axil_rresp == AXI_RESP_SLVERR) && (s_axil_rdata == '0);
  assign g_rsp_is_answer = g_answered && (s_axil_bvalid ? (s_axil_bresp == g_ans_resp_q) :
      (s_axil_rresp == g_ans_resp_q) && (s_axil_rdata == g_ans_rdata_q));
  assign g_rsp_cut = g_cut_q && (g_cut_id_q == g_id_q);

  a_rsp_channel :
  assert property (@(posedge reg_clk_i) disable iff (!g_live)
    g_rsp |-> (s_axil_bvalid ? g_we_q : !g_we_q));

  a_rsp_answer :
  assert property (@(posedge reg_clk_i) disable iff (!g_live)
    g_rsp |-> g_rsp_slverr0 || g_rsp_is_answer);

  a_rsp_cut :
  assert property (@(posedge reg_clk_i) disable iff (!g_live) g_rsp && g_rsp_cut |-> g_rsp_slverr0);

  a_take_issued :
  assert property (@(posedge core_clk_i) disable iff (!g_live) take |-> g_issued_q);

  a_take_once :
  assert property (@(posedge core_clk_i) disable iff (!g_live)
    take |-> !(g_take_q && g_take_id_q == g_id_q));
endmodule : amp_csr_xing_chk
