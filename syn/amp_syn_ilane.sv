// amp_syn_ilane: flat-port top of one inflate lane with its copy engine (amp_ilane, server
// parameters) for unit-by-unit synthesis (syn/config.mk with AMP_UNIT=ilane): the synthesis
// front end cannot take interface ports at the top. For timing only, never simulated: every
// port is registered once (reset included, as the top's reset register per unit does), so that
// the unit's own paths are timed from and to flops, as they are at the top, and not against the
// I/O budget. Each interface's inputs and outputs are one flat vector each, in the order of the
// interface's modport. The boundary registers add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_ilane
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned JOB_IN_W = 1 + TAG_W + QID_W + $bits(desc_t),
  localparam int unsigned DONE_OUT_W = 1 + TAG_W + $bits(job_result_t),
  localparam int unsigned RD_IN_W = 1 + 1 + DATA_BYTES * 8 + CNT_W + 1 + 1 + 2 + 1,
  localparam int unsigned RD_OUT_W = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + 16 + LEN_W + 1 + 1,
  localparam int unsigned WR_IN_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2,
  localparam int unsigned WR_OUT_W   = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 + CNT_W
                                       + 1 + 1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // Job: {valid, tag, qid, desc} in, ready out
  input  logic [      JOB_IN_W-1:0] job_in_i,
  output logic                      job_ready_o,
  // Done: ready in, {valid, tag, result} out
  input  logic                      done_ready_i,
  output logic [    DONE_OUT_W-1:0] done_out_o,
  // Source reads: modport req inputs and outputs
  input  logic [       RD_IN_W-1:0] rd_in_i,
  output logic [      RD_OUT_W-1:0] rd_out_o,
  // Output stream: modport wr inputs and outputs
  input  logic [       WR_IN_W-1:0] wr_in_i,
  output logic [      WR_OUT_W-1:0] wr_out_o,
  // Context restore reads and save writes
  input  logic [       RD_IN_W-1:0] ctx_rd_in_i,
  output logic [      RD_OUT_W-1:0] ctx_rd_out_o,
  input  logic [       WR_IN_W-1:0] ctx_wr_in_i,
  output logic [      WR_OUT_W-1:0] ctx_wr_out_o,
  // Abort lines, block-boundary halt {halt, step} in and stopped out, debug read
  input  logic [DCACHE_ENTRIES-1:0] job_abort_i,
  input  logic [               1:0] halt_in_i,
  output logic                      halt_stopped_o,
  input  logic [      DBG_ADDR_W:0] dbg_in_i,
  output logic [    DBG_DATA_W+2:0] dbg_out_o,
  // Event
  output logic [               7:0] evt_out_bytes_o
);
  amp_job_if job_if (.clk_i(clk_i));
  amp_done_if done_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) ctx_rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) ctx_wr_if (.clk_i(clk_i));
  amp_halt_if halt_if (.clk_i(clk_i));
  amp_dbgrd_if dbg_if (.clk_i(clk_i));

  logic                      rst_q;
  logic [      JOB_IN_W-1:0] job_in_q;
  logic                      done_ready_q;
  logic [       RD_IN_W-1:0] rd_in_q;
  logic [       WR_IN_W-1:0] wr_in_q;
  logic [       RD_IN_W-1:0] ctx_rd_in_q;
  logic [       WR_IN_W-1:0] ctx_wr_in_q;
  logic [               7:0] evt_out_bytes;
  logic [DCACHE_ENTRIES-1:0] job_abort_q;
  logic [               1:0] halt_in_q;
  logic [      DBG_ADDR_W:0] dbg_in_q;

  always_ff @(posedge clk_i) begin
    rst_q        <= rst_ni;
    job_in_q     <= job_in_i;
    done_ready_q <= done_ready_i;
    rd_in_q      <= rd_in_i;
    wr_in_q      <= wr_in_i;
    ctx_rd_in_q  <= ctx_rd_in_i;
    ctx_wr_in_q  <= ctx_wr_in_i;
    job_abort_q  <= job_abort_i;
    halt_in_q    <= halt_in_i;
    dbg_in_q     <= dbg_in_i;
  end

  assign {halt_if.halt, halt_if.step} = halt_in_q;
  assign {dbg_if.req_valid, dbg_if.req_addr} = dbg_in_q;

  assign {job_if.valid, job_if.tag, job_if.qid, job_if.desc} = job_in_q;
  assign done_if.ready = done_ready_q;
  assign {rd_if.cmd_ready, rd_if.rsp_valid, rd_if.rsp_data, rd_if.rsp_nbytes, rd_if.rsp_last,
          rd_if.rsp_err, rd_if.rsp_resp, rd_if.idle} = rd_in_q;
  assign {wr_if.open_ready, wr_if.dat_ready, wr_if.dat_full, wr_if.sts_valid, wr_if.sts_bytes,
          wr_if.sts_overflow, wr_if.sts_err, wr_if.sts_resp} = wr_in_q;
  assign {ctx_rd_if.cmd_ready, ctx_rd_if.rsp_valid, ctx_rd_if.rsp_data, ctx_rd_if.rsp_nbytes,
          ctx_rd_if.rsp_last, ctx_rd_if.rsp_err, ctx_rd_if.rsp_resp, ctx_rd_if.idle} =
      ctx_rd_in_q;
  assign {ctx_wr_if.open_ready, ctx_wr_if.dat_ready, ctx_wr_if.dat_full, ctx_wr_if.sts_valid,
          ctx_wr_if.sts_bytes, ctx_wr_if.sts_overflow, ctx_wr_if.sts_err, ctx_wr_if.sts_resp} =
      ctx_wr_in_q;

  always_ff @(posedge clk_i) begin
    job_ready_o <= job_if.ready;
    done_out_o <= {done_if.valid, done_if.tag, done_if.result};
    rd_out_o <= {
      rd_if.cmd_valid,
      rd_if.cmd_addr,
      rd_if.cmd_len,
      rd_if.cmd_tag,
      rd_if.cmd_gather,
      rd_if.cmd_gather_cnt,
      rd_if.cmd_skip,
      rd_if.rsp_ready,
      rd_if.abort
    };
    wr_out_o <= {
      wr_if.open_valid,
      wr_if.open_addr,
      wr_if.open_cap,
      wr_if.open_tag,
      wr_if.dat_valid,
      wr_if.dat_data,
      wr_if.dat_nbytes,
      wr_if.dat_last,
      wr_if.sts_ready
    };
    ctx_rd_out_o <= {
      ctx_rd_if.cmd_valid,
      ctx_rd_if.cmd_addr,
      ctx_rd_if.cmd_len,
      ctx_rd_if.cmd_tag,
      ctx_rd_if.cmd_gather,
      ctx_rd_if.cmd_gather_cnt,
      ctx_rd_if.cmd_skip,
      ctx_rd_if.rsp_ready,
      ctx_rd_if.abort
    };
    ctx_wr_out_o <= {
      ctx_wr_if.open_valid,
      ctx_wr_if.open_addr,
      ctx_wr_if.open_cap,
      ctx_wr_if.open_tag,
      ctx_wr_if.dat_valid,
      ctx_wr_if.dat_data,
      ctx_wr_if.dat_nbytes,
      ctx_wr_if.dat_last,
      ctx_wr_if.sts_ready
    };
    evt_out_bytes_o <= evt_out_bytes;
    halt_stopped_o <= halt_if.stopped;
    dbg_out_o <= {dbg_if.req_ready, dbg_if.rsp_valid, dbg_if.rsp_data, dbg_if.rsp_err};
  end

  amp_ilane #(
    .DATA_BYTES(DATA_BYTES)
  ) u_ilane (
    .clk_i          (clk_i),
    .rst_ni         (rst_q),
    .job            (job_if),
    .done           (done_if),
    .rd             (rd_if),
    .wr             (wr_if),
    .ctx_rd         (ctx_rd_if),
    .ctx_wr         (ctx_wr_if),
    .job_abort_i    (job_abort_q),
    .halt           (halt_if),
    .dbg            (dbg_if),
    .evt_out_bytes_o(evt_out_bytes)
  );
endmodule : amp_syn_ilane
