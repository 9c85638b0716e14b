// amp_syn_seg: flat-port top of the segment scheduler, feeders, checksum and output placement
// (amp_seg, server parameters, the holding buffer of amp_top) for unit-by-unit synthesis
// (syn/config.mk with AMP_UNIT=seg): the synthesis front end cannot take interface ports at
// the top. For timing only, never simulated: every port is registered once (reset included, as
// the top's reset register per unit does), so that the unit's own paths are timed from and to
// flops, as they are at the top, and not against the I/O budget. Each interface's inputs and
// outputs are one flat vector each (per lane for the lane ports), in the order of the
// interface's modport. The boundary registers add one cycle each way; one clock. PRIME_BYTES
// (default 2 * CLANE_BYTES: the match lane that primes at twice its search rate) sets the
// width of the lane byte port.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_seg
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned NUM_CLANES = BRINGUP ? BU_NUM_CLANES : SRV_NUM_CLANES,
  parameter int unsigned CLANE_BYTES = BRINGUP ? BU_CLANE_BYTES : SRV_CLANE_BYTES,
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  parameter int unsigned CWIN_BYTES = BRINGUP ? BU_CWIN_BYTES : SRV_CWIN_BYTES,
  parameter int unsigned PRIME_BYTES = 2 * CLANE_BYTES,
  localparam int unsigned HOLD_WORDS = 4 * CWIN_BYTES / DATA_BYTES,
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned BCNT_W = $clog2(PRIME_BYTES + 1),
  localparam int unsigned JOB_IN_W = 1 + TAG_W + QID_W + $bits(desc_t),
  localparam int unsigned DONE_W = 1 + TAG_W + $bits(job_result_t),
  localparam int unsigned SEG_OUT_W = 1 + $bits(seg_cmd_t),
  localparam int unsigned BYTES_OUT_W = 1 + PRIME_BYTES * 8 + BCNT_W + 1,
  localparam int unsigned CKS_OUT_W = 1 + TAG_W + 32 + 32 + 32,
  localparam int unsigned RD_IN_W = 1 + 1 + DATA_BYTES * 8 + CNT_W + 1 + 1 + 2 + 1,
  localparam int unsigned RD_OUT_W = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + 16 + LEN_W + 1 + 1,
  // Writer side of amp_wr_if (modport wr outputs) and DMA side (modport dma outputs)
  localparam int unsigned WRS_W       = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 +
      CNT_W + 1 + 1,
  localparam int unsigned DMAS_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  // Compress jobs: {valid, tag, qid, desc} in, ready out; done: ready in, {valid, tag,
  // result} out
  input  logic [      JOB_IN_W-1:0]                  job_in_i,
  output logic                                       job_ready_o,
  input  logic                                       done_ready_i,
  output logic [        DONE_W-1:0]                  done_out_o,
  input  logic [DCACHE_ENTRIES-1:0]                  job_abort_i,
  // Per lane: source reads, modport req inputs and outputs
  input  logic [    NUM_CLANES-1:0][    RD_IN_W-1:0] rd_in_i,
  output logic [    NUM_CLANES-1:0][   RD_OUT_W-1:0] rd_out_o,
  // Per lane: segment commands to the match lane, token buffer and encoder: ready in,
  // {valid, cmd} out
  input  logic [    NUM_CLANES-1:0]                  mlane_seg_ready_i,
  output logic [    NUM_CLANES-1:0][  SEG_OUT_W-1:0] mlane_seg_out_o,
  input  logic [    NUM_CLANES-1:0]                  tokbuf_seg_ready_i,
  output logic [    NUM_CLANES-1:0][  SEG_OUT_W-1:0] tokbuf_seg_out_o,
  input  logic [    NUM_CLANES-1:0]                  enc_seg_ready_i,
  output logic [    NUM_CLANES-1:0][  SEG_OUT_W-1:0] enc_seg_out_o,
  // Per lane: bytes to the match lane: ready in, {valid, data, nbytes, last} out
  input  logic [    NUM_CLANES-1:0]                  mlane_bytes_ready_i,
  output logic [    NUM_CLANES-1:0][BYTES_OUT_W-1:0] mlane_bytes_out_o,
  // Per lane: checksums to the encoder: ready in, {valid, tag, crc32, adler32, isize} out
  input  logic [    NUM_CLANES-1:0]                  enc_cks_ready_i,
  output logic [    NUM_CLANES-1:0][  CKS_OUT_W-1:0] enc_cks_out_o,
  // Per lane: segment done of the encoder: {valid, tag, result} in, ready out
  input  logic [    NUM_CLANES-1:0][     DONE_W-1:0] enc_done_in_i,
  output logic [    NUM_CLANES-1:0]                  enc_done_ready_o,
  // Per lane: the encoder's writer port (modport dma) and the lane's write DMA port (wr)
  input  logic [    NUM_CLANES-1:0][      WRS_W-1:0] enc_wr_in_i,
  output logic [    NUM_CLANES-1:0][     DMAS_W-1:0] enc_wr_out_o,
  input  logic [    NUM_CLANES-1:0][     DMAS_W-1:0] wr_in_i,
  output logic [    NUM_CLANES-1:0][      WRS_W-1:0] wr_out_o,
  // Compaction: write DMA port (wr) and read DMA port (req)
  input  logic [        DMAS_W-1:0]                  wr_comp_in_i,
  output logic [         WRS_W-1:0]                  wr_comp_out_o,
  input  logic [       RD_IN_W-1:0]                  rd_comp_in_i,
  output logic [      RD_OUT_W-1:0]                  rd_comp_out_o,
  // Per lane: read credit hold
  output logic [    NUM_CLANES-1:0]                  rd_hold_o
);
  amp_job_if job_if (.clk_i(clk_i));
  amp_done_if done_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_if[NUM_CLANES] (.clk_i(clk_i));
  amp_seg_if mlane_seg_if[NUM_CLANES] (.clk_i(clk_i));
  amp_bs_if #(.DATA_BYTES(PRIME_BYTES)) mlane_bytes_if[NUM_CLANES] (.clk_i(clk_i));
  amp_seg_if tokbuf_seg_if[NUM_CLANES] (.clk_i(clk_i));
  amp_seg_if enc_seg_if[NUM_CLANES] (.clk_i(clk_i));
  amp_cks_if enc_cks_if[NUM_CLANES] (.clk_i(clk_i));
  amp_done_if enc_done_if[NUM_CLANES] (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) enc_wr_if[NUM_CLANES] (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_if[NUM_CLANES] (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_comp_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_comp_if (.clk_i(clk_i));

  logic                      rst_q;
  logic [      JOB_IN_W-1:0] job_in_q;
  logic                      done_ready_q;
  logic [DCACHE_ENTRIES-1:0] job_abort_q;
  logic [        DMAS_W-1:0] wr_comp_in_q;
  logic [       RD_IN_W-1:0] rd_comp_in_q;
  logic [    NUM_CLANES-1:0] rd_hold;

  always_ff @(posedge clk_i) begin
    rst_q        <= rst_ni;
    job_in_q     <= job_in_i;
    done_ready_q <= done_ready_i;
    job_abort_q  <= job_abort_i;
    wr_comp_in_q <= wr_comp_in_i;
    rd_comp_in_q <= rd_comp_in_i;
  end

  assign {job_if.valid, job_if.tag, job_if.qid, job_if.desc} = job_in_q;
  assign done_if.ready = done_ready_q;
  assign {wr_comp_if.open_ready, wr_comp_if.dat_ready, wr_comp_if.dat_full, wr_comp_if.sts_valid,
          wr_comp_if.sts_bytes, wr_comp_if.sts_overflow, wr_comp_if.sts_err,
          wr_comp_if.sts_resp} = wr_comp_in_q;
  assign {rd_comp_if.cmd_ready, rd_comp_if.rsp_valid, rd_comp_if.rsp_data, rd_comp_if.rsp_nbytes,
          rd_comp_if.rsp_last, rd_comp_if.rsp_err, rd_comp_if.rsp_resp, rd_comp_if.idle} =
      rd_comp_in_q;

  always_ff @(posedge clk_i) begin
    job_ready_o <= job_if.ready;
    done_out_o <= {done_if.valid, done_if.tag, done_if.result};
    wr_comp_out_o <= {
      wr_comp_if.open_valid,
      wr_comp_if.open_addr,
      wr_comp_if.open_cap,
      wr_comp_if.open_tag,
      wr_comp_if.dat_valid,
      wr_comp_if.dat_data,
      wr_comp_if.dat_nbytes,
      wr_comp_if.dat_last,
      wr_comp_if.sts_ready
    };
    rd_comp_out_o <= {
      rd_comp_if.cmd_valid,
      rd_comp_if.cmd_addr,
      rd_comp_if.cmd_len,
      rd_comp_if.cmd_tag,
      rd_comp_if.cmd_gather,
      rd_comp_if.cmd_gather_cnt,
      rd_comp_if.cmd_skip,
      rd_comp_if.rsp_ready,
      rd_comp_if.abort
    };
    rd_hold_o <= rd_hold;
  end

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    logic [RD_IN_W-1:0] rd_in_q;
    logic               mlane_seg_ready_q;
    logic               tokbuf_seg_ready_q;
    logic               enc_seg_ready_q;
    logic               mlane_bytes_ready_q;
    logic               enc_cks_ready_q;
    logic [ DONE_W-1:0] enc_done_in_q;
    logic [  WRS_W-1:0] enc_wr_in_q;
    logic [ DMAS_W-1:0] wr_in_q;

    always_ff @(posedge clk_i) begin
      rd_in_q             <= rd_in_i[l];
      mlane_seg_ready_q   <= mlane_seg_ready_i[l];
      tokbuf_seg_ready_q  <= tokbuf_seg_ready_i[l];
      enc_seg_ready_q     <= enc_seg_ready_i[l];
      mlane_bytes_ready_q <= mlane_bytes_ready_i[l];
      enc_cks_ready_q     <= enc_cks_ready_i[l];
      enc_done_in_q       <= enc_done_in_i[l];
      enc_wr_in_q         <= enc_wr_in_i[l];
      wr_in_q             <= wr_in_i[l];
    end

    assign {rd_if[l].cmd_ready, rd_if[l].rsp_valid, rd_if[l].rsp_data, rd_if[l].rsp_nbytes,
            rd_if[l].rsp_last, rd_if[l].rsp_err, rd_if[l].rsp_resp, rd_if[l].idle} = rd_in_q;
    assign mlane_seg_if[l].ready = mlane_seg_ready_q;
    assign tokbuf_seg_if[l].ready = tokbuf_seg_ready_q;
    assign enc_seg_if[l].ready = enc_seg_ready_q;
    assign mlane_bytes_if[l].ready = mlane_bytes_ready_q;
    assign enc_cks_if[l].ready = enc_cks_ready_q;
    assign {enc_done_if[l].valid, enc_done_if[l].tag, enc_done_if[l].result} = enc_done_in_q;
    assign {enc_wr_if[l].open_valid, enc_wr_if[l].open_addr, enc_wr_if[l].open_cap,
            enc_wr_if[l].open_tag, enc_wr_if[l].dat_valid, enc_wr_if[l].dat_data,
            enc_wr_if[l].dat_nbytes, enc_wr_if[l].dat_last, enc_wr_if[l].sts_ready} = enc_wr_in_q;
    assign {wr_if[l].open_ready, wr_if[l].dat_ready, wr_if[l].dat_full, wr_if[l].sts_valid,
            wr_if[l].sts_bytes, wr_if[l].sts_overflow, wr_if[l].sts_err, wr_if[l].sts_resp} =
        wr_in_q;

    always_ff @(posedge clk_i) begin
      rd_out_o[l] <= {
        rd_if[l].cmd_valid,
        rd_if[l].cmd_addr,
        rd_if[l].cmd_len,
        rd_if[l].cmd_tag,
        rd_if[l].cmd_gather,
        rd_if[l].cmd_gather_cnt,
        rd_if[l].cmd_skip,
        rd_if[l].rsp_ready,
        rd_if[l].abort
      };
      mlane_seg_out_o[l] <= {mlane_seg_if[l].valid, mlane_seg_if[l].cmd};
      tokbuf_seg_out_o[l] <= {tokbuf_seg_if[l].valid, tokbuf_seg_if[l].cmd};
      enc_seg_out_o[l] <= {enc_seg_if[l].valid, enc_seg_if[l].cmd};
      mlane_bytes_out_o[l] <= {
        mlane_bytes_if[l].valid,
        mlane_bytes_if[l].data,
        mlane_bytes_if[l].nbytes,
        mlane_bytes_if[l].last
      };
      enc_cks_out_o[l] <= {
        enc_cks_if[l].valid,
        enc_cks_if[l].tag,
        enc_cks_if[l].crc32,
        enc_cks_if[l].adler32,
        enc_cks_if[l].isize
      };
      enc_done_ready_o[l] <= enc_done_if[l].ready;
      enc_wr_out_o[l] <= {
        enc_wr_if[l].open_ready,
        enc_wr_if[l].dat_ready,
        enc_wr_if[l].dat_full,
        enc_wr_if[l].sts_valid,
        enc_wr_if[l].sts_bytes,
        enc_wr_if[l].sts_overflow,
        enc_wr_if[l].sts_err,
        enc_wr_if[l].sts_resp
      };
      wr_out_o[l] <= {
        wr_if[l].open_valid,
        wr_if[l].open_addr,
        wr_if[l].open_cap,
        wr_if[l].open_tag,
        wr_if[l].dat_valid,
        wr_if[l].dat_data,
        wr_if[l].dat_nbytes,
        wr_if[l].dat_last,
        wr_if[l].sts_ready
      };
    end
  end

  amp_seg #(
    .NUM_CLANES (NUM_CLANES),
    .CLANE_BYTES(CLANE_BYTES),
    .DATA_BYTES (DATA_BYTES),
    .CWIN_BYTES (CWIN_BYTES),
    .HOLD_WORDS (HOLD_WORDS),
    .PRIME_BYTES(PRIME_BYTES)
  ) u_seg (
    .clk_i      (clk_i),
    .rst_ni     (rst_q),
    .job        (job_if),
    .done       (done_if),
    .job_abort_i(job_abort_q),
    .rd         (rd_if),
    .mlane_seg  (mlane_seg_if),
    .mlane_bytes(mlane_bytes_if),
    .tokbuf_seg (tokbuf_seg_if),
    .enc_seg    (enc_seg_if),
    .enc_cks    (enc_cks_if),
    .enc_done   (enc_done_if),
    .enc_wr     (enc_wr_if),
    .wr         (wr_if),
    .wr_comp    (wr_comp_if),
    .rd_comp    (rd_comp_if),
    .rd_hold_o  (rd_hold)
  );
endmodule : amp_syn_seg
