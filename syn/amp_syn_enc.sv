// amp_syn_enc: flat-port top of one encoder and bit packer (amp_enc, server parameters) for
// unit-by-unit synthesis (syn/config.mk with AMP_UNIT=enc): the synthesis front end cannot take
// interface ports at the top. For timing only, never simulated: every port is registered once
// (reset included, as the top's reset register per unit does), so that the unit's own paths
// are timed from and to flops, as they are at the top, and not against the I/O budget. Each
// interface's inputs and outputs are one flat vector each, in the order of the interface's
// modport. The boundary registers add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_enc
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned N_TOK = BRINGUP ? BU_CLANE_BYTES : SRV_CLANE_BYTES,
  parameter int unsigned DATA_BYTES = (BRINGUP ? BU_AXI_DATA_W : SRV_AXI_DATA_W) / 8,
  parameter int unsigned CWIN_BYTES = BRINGUP ? BU_CWIN_BYTES : SRV_CWIN_BYTES,
  localparam int unsigned TCNT_W = $clog2(N_TOK + 1),
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1),
  localparam int unsigned HNB_W = $clog2(HTB_HDR_W + 1),
  localparam int unsigned SEG_IN_W = 1 + $bits(seg_cmd_t),
  localparam int unsigned TOK_IN_W = 1 + N_TOK * TOKEN_W + TCNT_W + 1 + 1 + 1,
  localparam int unsigned CKS_IN_W = 1 + TAG_W + 32 + 32 + 32,
  localparam int unsigned HTB_IN_W   = 1 + 2 + 1 + HTB_IDX_W + MAX_CODE_LEN + 4 + 1 + HTB_HDR_W +
      HNB_W + 1,
  localparam int unsigned RD_IN_W = 1 + 1 + DATA_BYTES * 8 + CNT_W + 1 + 1 + 2,
  localparam int unsigned RD_OUT_W = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + 16 + LEN_W + 1 + 1,
  localparam int unsigned WR_IN_W = 1 + 1 + 1 + 1 + LEN_W + 1 + 1 + 2,
  localparam int unsigned WR_OUT_W   = 1 + AXI_ADDR_W + LEN_W + TAG_W + 1 + DATA_BYTES * 8 + CNT_W
      + 1 + 1,
  localparam int unsigned DONE_OUT_W = 1 + TAG_W + $bits(job_result_t)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Segment command: {valid, cmd} in, ready out
  input  logic [  SEG_IN_W-1:0] seg_in_i,
  output logic                  seg_ready_o,
  // Tokens: {valid, tok, count, eob, cred, last} in, ready out
  input  logic [  TOK_IN_W-1:0] tok_in_i,
  output logic                  tok_ready_o,
  // Checksums: {valid, tag, crc32, adler32, isize} in, ready out
  input  logic [  CKS_IN_W-1:0] cks_in_i,
  output logic                  cks_ready_o,
  // Table builder results, modport enc: {res_valid, res_btype, tbl_valid, tbl_sym, tbl_code,
  // tbl_len, hdr_valid, hdr_bits, hdr_nbits, hdr_last} in, {res_ready, tbl_ready, hdr_ready} out
  input  logic [  HTB_IN_W-1:0] htb_in_i,
  output logic [           2:0] htb_out_o,
  // Stored-block source re-reads: modport req inputs (but idle, which the unit does not read)
  // and outputs
  input  logic [   RD_IN_W-1:0] src_rd_in_i,
  output logic [  RD_OUT_W-1:0] src_rd_out_o,
  // Writer port: modport wr inputs and outputs
  input  logic [   WR_IN_W-1:0] wr_in_i,
  output logic [  WR_OUT_W-1:0] wr_out_o,
  // Segment done: ready in, {valid, tag, result} out
  input  logic                  done_ready_i,
  output logic [DONE_OUT_W-1:0] done_out_o,
  // Block-boundary halt: {halt, step} in, stopped out
  input  logic [           1:0] halt_in_i,
  output logic                  halt_stopped_o,
  // Debug reads: {req_valid, req_addr} in, {req_ready, rsp_valid, rsp_data, rsp_err} out
  input  logic [  DBG_ADDR_W:0] dbg_in_i,
  output logic [DBG_DATA_W+2:0] dbg_out_o
);
  amp_seg_if seg_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(N_TOK)) tok_if (.clk_i(clk_i));
  amp_cks_if cks_if (.clk_i(clk_i));
  amp_htb_if htb_if (.clk_i(clk_i));
  amp_rd_if #(.DATA_BYTES(DATA_BYTES)) rd_if (.clk_i(clk_i));
  amp_wr_if #(.DATA_BYTES(DATA_BYTES)) wr_if (.clk_i(clk_i));
  amp_done_if done_if (.clk_i(clk_i));
  amp_halt_if halt_if (.clk_i(clk_i));
  amp_dbgrd_if dbg_if (.clk_i(clk_i));

  logic                rst_q;
  logic [SEG_IN_W-1:0] seg_in_q;
  logic [TOK_IN_W-1:0] tok_in_q;
  logic [CKS_IN_W-1:0] cks_in_q;
  logic [HTB_IN_W-1:0] htb_in_q;
  logic [ RD_IN_W-1:0] rd_in_q;
  logic [ WR_IN_W-1:0] wr_in_q;
  logic                done_ready_q;
  logic [         1:0] halt_in_q;
  logic [DBG_ADDR_W:0] dbg_in_q;

  always_ff @(posedge clk_i) begin
    rst_q        <= rst_ni;
    seg_in_q     <= seg_in_i;
    tok_in_q     <= tok_in_i;
    cks_in_q     <= cks_in_i;
    htb_in_q     <= htb_in_i;
    rd_in_q      <= src_rd_in_i;
    wr_in_q      <= wr_in_i;
    done_ready_q <= done_ready_i;
    halt_in_q    <= halt_in_i;
    dbg_in_q     <= dbg_in_i;
  end

  assign {seg_if.valid, seg_if.cmd} = seg_in_q;
  assign {tok_if.valid, tok_if.tok, tok_if.count, tok_if.eob, tok_if.cred, tok_if.last} = tok_in_q;
  assign {cks_if.valid, cks_if.tag, cks_if.crc32, cks_if.adler32, cks_if.isize} = cks_in_q;
  assign {htb_if.res_valid, htb_if.res_btype, htb_if.tbl_valid, htb_if.tbl_sym, htb_if.tbl_code,
          htb_if.tbl_len, htb_if.hdr_valid, htb_if.hdr_bits, htb_if.hdr_nbits, htb_if.hdr_last} =
      htb_in_q;
  assign {rd_if.cmd_ready, rd_if.rsp_valid, rd_if.rsp_data, rd_if.rsp_nbytes, rd_if.rsp_last,
          rd_if.rsp_err, rd_if.rsp_resp} = rd_in_q;
  assign {wr_if.open_ready, wr_if.dat_ready, wr_if.dat_full, wr_if.sts_valid, wr_if.sts_bytes,
          wr_if.sts_overflow, wr_if.sts_err, wr_if.sts_resp} = wr_in_q;
  assign done_if.ready = done_ready_q;
  assign {halt_if.halt, halt_if.step} = halt_in_q;
  assign {dbg_if.req_valid, dbg_if.req_addr} = dbg_in_q;

  always_ff @(posedge clk_i) begin
    seg_ready_o <= seg_if.ready;
    tok_ready_o <= tok_if.ready;
    cks_ready_o <= cks_if.ready;
    htb_out_o <= {htb_if.res_ready, htb_if.tbl_ready, htb_if.hdr_ready};
    src_rd_out_o <= {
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
    done_out_o <= {done_if.valid, done_if.tag, done_if.result};
    halt_stopped_o <= halt_if.stopped;
    dbg_out_o <= {dbg_if.req_ready, dbg_if.rsp_valid, dbg_if.rsp_data, dbg_if.rsp_err};
  end

  amp_enc #(
    .N_TOK     (N_TOK),
    .DATA_BYTES(DATA_BYTES),
    .CWIN_BYTES(CWIN_BYTES)
  ) u_enc (
    .clk_i   (clk_i),
    .rst_ni  (rst_q),
    .seg     (seg_if),
    .tok     (tok_if),
    .cks     (cks_if),
    .htb     (htb_if),
    .src_rd  (rd_if),
    .wr      (wr_if),
    .done    (done_if),
    .halt    (halt_if),
    .dbg_code(dbg_if)
  );
endmodule : amp_syn_enc
