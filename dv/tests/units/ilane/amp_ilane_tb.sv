// amp_ilane_tb: unit test wrapper of the inflate lane (amp_ilane) for the cocotb bench.
// Instantiates the job, done, source read, output write, context read and context write
// interfaces and the DUT and exposes them as flat ports: the descriptor as one packed desc_t
// vector, the result as one packed job_result_t vector, read and write data as DATA_BYTES bytes
// (byte k at bits [8k+7:8k]). The bench's Python port models serve all four DMA ports (the
// context ports from the bench's context memory).
// No logic of its own: every signal is a wire between the flat ports and the interfaces, so the
// wrapper adds no latency and no handshake of its own. Assertions start disabled and are enabled
// at the first clock edge that samples reset low: with random initial state the simulator's
// first evaluation can see a rising clock edge with a random rst_ni and random state, before the
// bench drives reset.
module amp_ilane_tb
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = SRV_AXI_DATA_W / 8,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // Job
  input  logic                           job_valid_i,
  output logic                           job_ready_o,
  input  logic [              TAG_W-1:0] job_tag_i,
  input  logic [              QID_W-1:0] job_qid_i,
  input  logic [      $bits(desc_t)-1:0] job_desc_i,
  // Done
  output logic                           done_valid_o,
  input  logic                           done_ready_i,
  output logic [              TAG_W-1:0] done_tag_o,
  output logic [$bits(job_result_t)-1:0] done_result_o,
  // Read requester: command
  output logic                           rd_cmd_valid_o,
  input  logic                           rd_cmd_ready_i,
  output logic [         AXI_ADDR_W-1:0] rd_cmd_addr_o,
  output logic [              LEN_W-1:0] rd_cmd_len_o,
  output logic [              TAG_W-1:0] rd_cmd_tag_o,
  output logic                           rd_cmd_gather_o,
  output logic [                   15:0] rd_cmd_gather_cnt_o,
  output logic [              LEN_W-1:0] rd_cmd_skip_o,
  // Read requester: return
  input  logic                           rd_rsp_valid_i,
  output logic                           rd_rsp_ready_o,
  input  logic [       DATA_BYTES*8-1:0] rd_rsp_data_i,
  input  logic [              CNT_W-1:0] rd_rsp_nbytes_i,
  input  logic                           rd_rsp_last_i,
  input  logic                           rd_rsp_err_i,
  input  logic [                    1:0] rd_rsp_resp_i,
  // Read requester: abort and idle
  output logic                           rd_abort_o,
  input  logic                           rd_idle_i,
  // Write stream: open
  output logic                           wr_open_valid_o,
  input  logic                           wr_open_ready_i,
  output logic [         AXI_ADDR_W-1:0] wr_open_addr_o,
  output logic [              LEN_W-1:0] wr_open_cap_o,
  output logic [              TAG_W-1:0] wr_open_tag_o,
  // Write stream: data
  output logic                           wr_dat_valid_o,
  input  logic                           wr_dat_ready_i,
  output logic [       DATA_BYTES*8-1:0] wr_dat_data_o,
  output logic [              CNT_W-1:0] wr_dat_nbytes_o,
  output logic                           wr_dat_last_o,
  input  logic                           wr_dat_full_i,
  // Write stream: status
  input  logic                           wr_sts_valid_i,
  output logic                           wr_sts_ready_o,
  input  logic [              LEN_W-1:0] wr_sts_bytes_i,
  input  logic                           wr_sts_overflow_i,
  input  logic                           wr_sts_err_i,
  input  logic [                    1:0] wr_sts_resp_i,
  // Context read (restore): command
  output logic                           cr_cmd_valid_o,
  input  logic                           cr_cmd_ready_i,
  output logic [         AXI_ADDR_W-1:0] cr_cmd_addr_o,
  output logic [              LEN_W-1:0] cr_cmd_len_o,
  output logic [              TAG_W-1:0] cr_cmd_tag_o,
  output logic                           cr_cmd_gather_o,
  output logic [                   15:0] cr_cmd_gather_cnt_o,
  output logic [              LEN_W-1:0] cr_cmd_skip_o,
  // Context read: return, abort and idle
  input  logic                           cr_rsp_valid_i,
  output logic                           cr_rsp_ready_o,
  input  logic [       DATA_BYTES*8-1:0] cr_rsp_data_i,
  input  logic [              CNT_W-1:0] cr_rsp_nbytes_i,
  input  logic                           cr_rsp_last_i,
  input  logic                           cr_rsp_err_i,
  input  logic [                    1:0] cr_rsp_resp_i,
  output logic                           cr_abort_o,
  input  logic                           cr_idle_i,
  // Context write (save): open
  output logic                           cw_open_valid_o,
  input  logic                           cw_open_ready_i,
  output logic [         AXI_ADDR_W-1:0] cw_open_addr_o,
  output logic [              LEN_W-1:0] cw_open_cap_o,
  output logic [              TAG_W-1:0] cw_open_tag_o,
  // Context write: data
  output logic                           cw_dat_valid_o,
  input  logic                           cw_dat_ready_i,
  output logic [       DATA_BYTES*8-1:0] cw_dat_data_o,
  output logic [              CNT_W-1:0] cw_dat_nbytes_o,
  output logic                           cw_dat_last_o,
  input  logic                           cw_dat_full_i,
  // Context write: status
  input  logic                           cw_sts_valid_i,
  output logic                           cw_sts_ready_o,
  input  logic [              LEN_W-1:0] cw_sts_bytes_i,
  input  logic                           cw_sts_overflow_i,
  input  logic                           cw_sts_err_i,
  input  logic [                    1:0] cw_sts_resp_i,
  // Events
  output logic [                    7:0] evt_out_bytes_o
);

  initial $assertoff;

  always @(posedge clk_i) begin
    if (!rst_ni) $asserton;
  end

  amp_job_if job_if (.clk_i(clk_i));
  amp_done_if done_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) ctx_rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) ctx_wr_if (.clk_i(clk_i));
  amp_halt_if halt_if (.clk_i(clk_i));
  amp_dbgrd_if dbg_if (.clk_i(clk_i));

  // The bench has no abort, halt or debug-read model yet: those inputs are held idle.
  assign halt_if.halt = 1'b0;
  assign halt_if.step = 1'b0;
  assign dbg_if.req_valid = 1'b0;
  assign dbg_if.req_addr = '0;

  assign cr_cmd_valid_o = ctx_rd_if.cmd_valid;
  assign ctx_rd_if.cmd_ready = cr_cmd_ready_i;
  assign cr_cmd_addr_o = ctx_rd_if.cmd_addr;
  assign cr_cmd_len_o = ctx_rd_if.cmd_len;
  assign cr_cmd_tag_o = ctx_rd_if.cmd_tag;
  assign cr_cmd_gather_o = ctx_rd_if.cmd_gather;
  assign cr_cmd_gather_cnt_o = ctx_rd_if.cmd_gather_cnt;
  assign cr_cmd_skip_o = ctx_rd_if.cmd_skip;
  assign ctx_rd_if.rsp_valid = cr_rsp_valid_i;
  assign cr_rsp_ready_o = ctx_rd_if.rsp_ready;
  assign ctx_rd_if.rsp_data = cr_rsp_data_i;
  assign ctx_rd_if.rsp_nbytes = cr_rsp_nbytes_i;
  assign ctx_rd_if.rsp_last = cr_rsp_last_i;
  assign ctx_rd_if.rsp_err = cr_rsp_err_i;
  assign ctx_rd_if.rsp_resp = cr_rsp_resp_i;
  assign cr_abort_o = ctx_rd_if.abort;
  assign ctx_rd_if.idle = cr_idle_i;

  assign cw_open_valid_o = ctx_wr_if.open_valid;
  assign ctx_wr_if.open_ready = cw_open_ready_i;
  assign cw_open_addr_o = ctx_wr_if.open_addr;
  assign cw_open_cap_o = ctx_wr_if.open_cap;
  assign cw_open_tag_o = ctx_wr_if.open_tag;
  assign cw_dat_valid_o = ctx_wr_if.dat_valid;
  assign ctx_wr_if.dat_ready = cw_dat_ready_i;
  assign cw_dat_data_o = ctx_wr_if.dat_data;
  assign cw_dat_nbytes_o = ctx_wr_if.dat_nbytes;
  assign cw_dat_last_o = ctx_wr_if.dat_last;
  assign ctx_wr_if.dat_full = cw_dat_full_i;
  assign ctx_wr_if.sts_valid = cw_sts_valid_i;
  assign cw_sts_ready_o = ctx_wr_if.sts_ready;
  assign ctx_wr_if.sts_bytes = cw_sts_bytes_i;
  assign ctx_wr_if.sts_overflow = cw_sts_overflow_i;
  assign ctx_wr_if.sts_err = cw_sts_err_i;
  assign ctx_wr_if.sts_resp = cw_sts_resp_i;

  assign job_if.valid = job_valid_i;
  assign job_if.tag = job_tag_i;
  assign job_if.qid = job_qid_i;
  assign job_if.desc = desc_t'(job_desc_i);
  assign job_ready_o = job_if.ready;

  assign done_valid_o = done_if.valid;
  assign done_if.ready = done_ready_i;
  assign done_tag_o = done_if.tag;
  assign done_result_o = done_if.result;

  assign rd_cmd_valid_o = rd_if.cmd_valid;
  assign rd_if.cmd_ready = rd_cmd_ready_i;
  assign rd_cmd_addr_o = rd_if.cmd_addr;
  assign rd_cmd_len_o = rd_if.cmd_len;
  assign rd_cmd_tag_o = rd_if.cmd_tag;
  assign rd_cmd_gather_o = rd_if.cmd_gather;
  assign rd_cmd_gather_cnt_o = rd_if.cmd_gather_cnt;
  assign rd_cmd_skip_o = rd_if.cmd_skip;
  assign rd_if.rsp_valid = rd_rsp_valid_i;
  assign rd_rsp_ready_o = rd_if.rsp_ready;
  assign rd_if.rsp_data = rd_rsp_data_i;
  assign rd_if.rsp_nbytes = rd_rsp_nbytes_i;
  assign rd_if.rsp_last = rd_rsp_last_i;
  assign rd_if.rsp_err = rd_rsp_err_i;
  assign rd_if.rsp_resp = rd_rsp_resp_i;
  assign rd_abort_o = rd_if.abort;
  assign rd_if.idle = rd_idle_i;

  assign wr_open_valid_o = wr_if.open_valid;
  assign wr_if.open_ready = wr_open_ready_i;
  assign wr_open_addr_o = wr_if.open_addr;
  assign wr_open_cap_o = wr_if.open_cap;
  assign wr_open_tag_o = wr_if.open_tag;
  assign wr_dat_valid_o = wr_if.dat_valid;
  assign wr_if.dat_ready = wr_dat_ready_i;
  assign wr_dat_data_o = wr_if.dat_data;
  assign wr_dat_nbytes_o = wr_if.dat_nbytes;
  assign wr_dat_last_o = wr_if.dat_last;
  assign wr_if.dat_full = wr_dat_full_i;
  assign wr_if.sts_valid = wr_sts_valid_i;
  assign wr_sts_ready_o = wr_if.sts_ready;
  assign wr_if.sts_bytes = wr_sts_bytes_i;
  assign wr_if.sts_overflow = wr_sts_overflow_i;
  assign wr_if.sts_err = wr_sts_err_i;
  assign wr_if.sts_resp = wr_sts_resp_i;

  amp_ilane #(
    .DATA_BYTES(DATA_BYTES)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job            (job_if),
    .done           (done_if),
    .rd             (rd_if),
    .wr             (wr_if),
    .ctx_rd         (ctx_rd_if),
    .ctx_wr         (ctx_wr_if),
    .job_abort_i    ('0),
    .halt           (halt_if),
    .dbg            (dbg_if),
    .evt_out_bytes_o(evt_out_bytes_o)
  );

endmodule : amp_ilane_tb
