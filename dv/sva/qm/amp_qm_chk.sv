// amp_qm_chk: bound checker of amp_qm's ports (passive, no outputs).
// Checks: every valid/ready handshake of the unit, outputs and inputs alike, holds valid with a
// stable payload until ready (desc_rd command and return, cmpl_wr and msi_wr open, data and
// status, the job and done ports, amp_csr_if requests); one amp_csr_if response per accepted
// request and never a second request while one is outstanding; qerr_o is known and zero above
// NUM_QUEUES. Completion order is checked by amp_qm_order_chk. Reset (rst_ni low) disables every
// property.
module amp_qm_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NPORT      = 3,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned DATA_W     = DATA_BYTES * 8,
  localparam int unsigned NB_W       = $clog2(DATA_BYTES + 1),
  localparam int unsigned RES_W      = $bits(job_result_t)
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  // amp_csr_if
  input logic                              req_valid,
  input logic                              req_ready,
  input logic                              req_we,
  input logic [CSR_ADDR_W-1:0]             req_addr,
  input logic [CSR_DATA_W-1:0]             req_wdata,
  input logic [CSR_STRB_W-1:0]             req_wstrb,
  input logic                              rsp_valid,
  input logic                              rsp_err,
  // desc_rd
  input logic                              rd_cmd_valid,
  input logic                              rd_cmd_ready,
  input logic [AXI_ADDR_W-1:0]             rd_cmd_addr,
  input logic [     LEN_W-1:0]             rd_cmd_len,
  input logic                              rd_rsp_valid,
  input logic                              rd_rsp_ready,
  input logic [    DATA_W-1:0]             rd_rsp_data,
  input logic                              rd_rsp_last,
  input logic                              rd_rsp_err,
  // cmpl_wr
  input logic                              cw_open_valid,
  input logic                              cw_open_ready,
  input logic [AXI_ADDR_W-1:0]             cw_open_addr,
  input logic [     LEN_W-1:0]             cw_open_cap,
  input logic [     TAG_W-1:0]             cw_open_tag,
  input logic                              cw_dat_valid,
  input logic                              cw_dat_ready,
  input logic [    DATA_W-1:0]             cw_dat_data,
  input logic [      NB_W-1:0]             cw_dat_nbytes,
  input logic                              cw_dat_last,
  input logic                              cw_sts_valid,
  input logic                              cw_sts_ready,
  input logic                              cw_sts_err,
  // msi_wr
  input logic                              mw_open_valid,
  input logic                              mw_open_ready,
  input logic [AXI_ADDR_W-1:0]             mw_open_addr,
  input logic [     LEN_W-1:0]             mw_open_cap,
  input logic                              mw_dat_valid,
  input logic                              mw_dat_ready,
  input logic [    DATA_W-1:0]             mw_dat_data,
  input logic                              mw_dat_last,
  input logic                              mw_sts_valid,
  input logic                              mw_sts_ready,
  input logic                              mw_sts_err,
  // Job and done ports (0 compress, 1 + l inflate lane l)
  input logic [     NPORT-1:0]             job_valid,
  input logic [     NPORT-1:0]             job_ready,
  input logic [     NPORT-1:0][ TAG_W-1:0] job_tag,
  input logic [     NPORT-1:0][DESC_W-1:0] job_desc,
  input logic [     NPORT-1:0]             done_valid,
  input logic [     NPORT-1:0]             done_ready,
  input logic [     NPORT-1:0][ TAG_W-1:0] done_tag,
  input logic [     NPORT-1:0][ RES_W-1:0] done_result,
  // Status
  input logic [MAX_QUEUES-1:0]             qerr
);
  logic csr_outstanding_q;
  logic csr_req_fire;

  property p_hold(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // Register window
  a_csr_req_hold :
  assert property (p_hold(req_valid, req_ready, 1024'({req_we, req_addr, req_wdata, req_wstrb})));

  assign csr_req_fire = req_valid & req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_outstanding_q <= 1'b0;
    end else if (csr_req_fire) begin
      csr_outstanding_q <= 1'b1;
    end else if (rsp_valid) begin
      csr_outstanding_q <= 1'b0;
    end
  end

  a_csr_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_req_fire |-> !csr_outstanding_q);
  a_csr_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> csr_outstanding_q);
  a_csr_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |=> !rsp_valid);

  // Read requester port
  a_rd_cmd_hold :
  assert property (p_hold(rd_cmd_valid, rd_cmd_ready, 1024'({rd_cmd_addr, rd_cmd_len})));
  a_rd_rsp_hold :
  assert property (p_hold(
      rd_rsp_valid, rd_rsp_ready, 1024'({rd_rsp_data, rd_rsp_last, rd_rsp_err})
  ));
  a_rd_cmd_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_cmd_valid |-> (rd_cmd_len != 0) && (rd_cmd_len <= 256) &&
                                    (rd_cmd_len[5:0] == 6'd0) && (rd_cmd_addr[5:0] == 6'd0));

  // Write ports
  a_cw_open_hold :
  assert property (p_hold(
      cw_open_valid, cw_open_ready, 1024'({cw_open_addr, cw_open_cap, cw_open_tag})
  ));
  a_cw_dat_hold :
  assert property (p_hold(
      cw_dat_valid, cw_dat_ready, 1024'({cw_dat_data, cw_dat_nbytes, cw_dat_last})
  ));
  a_cw_sts_hold :
  assert property (p_hold(cw_sts_valid, cw_sts_ready, 1024'(cw_sts_err)));
  a_cw_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                              cw_open_valid |-> (cw_open_cap == LEN_W'(CMPL_BYTES)));
  a_mw_open_hold :
  assert property (p_hold(mw_open_valid, mw_open_ready, 1024'({mw_open_addr, mw_open_cap})));
  a_mw_dat_hold :
  assert property (p_hold(mw_dat_valid, mw_dat_ready, 1024'({mw_dat_data, mw_dat_last})));
  a_mw_sts_hold :
  assert property (p_hold(mw_sts_valid, mw_sts_ready, 1024'(mw_sts_err)));

  // Job and done ports
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_job_hold :
    assert property (p_hold(job_valid[p], job_ready[p], 1024'({job_tag[p], job_desc[p]})));
    a_done_hold :
    assert property (p_hold(done_valid[p], done_ready[p], 1024'({done_tag[p], done_result[p]})));
  end

  a_qerr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(qerr));
  if (NUM_QUEUES < MAX_QUEUES) begin : g_qerr_zero
    a_qerr_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) qerr[MAX_QUEUES-1:NUM_QUEUES] == '0);
  end
endmodule : amp_qm_chk
