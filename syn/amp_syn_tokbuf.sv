// amp_syn_tokbuf: flat-port top of one token buffer and histogram (amp_tokbuf, server
// parameters) for unit-by-unit synthesis (syn/config.mk with AMP_UNIT=tokbuf): the synthesis
// front end cannot take interface ports at the top. For timing only, never simulated: every
// port is registered once (reset included, as the top's reset register per unit does), so that
// the unit's own paths are timed from and to flops, as they are at the top, and not against the
// I/O budget. Each interface's inputs and outputs are one flat vector each, in the order of the
// interface's declarations. The lane's table-builder interface is one instance, as at the top:
// the unit drives the tb modport's outputs and reads its inputs, which the ports drive (the
// observed port's other signals are not read); of the halt port only the stopped flag is read.
// The boundary registers add one cycle each way; one clock.
// The bring-up configuration's parameters where AMP_BRINGUP is defined (AMP_CONFIG=bringup).
module amp_syn_tokbuf
  import amp_pkg::*;
#(
`ifdef AMP_BRINGUP
  parameter bit BRINGUP = 1'b1,
`else
  parameter bit BRINGUP = 1'b0,
`endif
  parameter int unsigned N_TOK = BRINGUP ? BU_CLANE_BYTES : SRV_CLANE_BYTES,
  parameter int unsigned DEPTH = BRINGUP ? BU_TOKBUF_DEPTH : SRV_TOKBUF_DEPTH,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1),
  localparam int unsigned TOK_W = 1 + N_TOK * TOKEN_W + CNT_W + 1 + 1 + 1,
  localparam int unsigned HTB_OUT_W = 1 + 2 + 1 + HTB_SRC_W + HIST_RD_N * HIST_W,
  localparam int unsigned HTB_IN_W = 1 + 1 + HTB_IDX_W + 1,
  localparam int unsigned DBG_IN_W = 1 + DBG_ADDR_W,
  localparam int unsigned DBG_OUT_W = 1 + 1 + DBG_DATA_W + 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Segment command: {valid, cmd} in, ready out
  input  logic [1+$bits(seg_cmd_t)-1:0] seg_in_i,
  output logic                          seg_ready_o,
  // Tokens from the selector: {valid, tok, count, eob, cred, last} in, ready out
  input  logic [             TOK_W-1:0] tok_in_i,
  output logic                          tok_in_ready_o,
  // Tokens to the encoder: ready in, {valid, tok, count, eob, cred, last} out
  input  logic                          tok_out_ready_i,
  output logic [             TOK_W-1:0] tok_out_o,
  // Table builder: {req_ready, hist_rd_en, hist_rd_idx, hist_done} in, modport tb outputs out
  input  logic [          HTB_IN_W-1:0] htb_in_i,
  output logic [         HTB_OUT_W-1:0] htb_out_o,
  // Encoder halt port, observed: stopped
  input  logic                          halt_stopped_i,
  // Debug reads: {req_valid, req_addr} in, {req_ready, rsp_valid, rsp_data, rsp_err} out
  input  logic [          DBG_IN_W-1:0] dbg_in_i,
  output logic [         DBG_OUT_W-1:0] dbg_out_o
);
  amp_seg_if seg_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(N_TOK)) tok_in_if (.clk_i(clk_i));
  amp_tok_if #(.N_TOK(N_TOK)) tok_out_if (.clk_i(clk_i));
  amp_htb_if htb_if (.clk_i(clk_i));
  amp_halt_if halt_if (.clk_i(clk_i));
  amp_dbgrd_if dbg_if (.clk_i(clk_i));

  logic                          rst_q;
  logic [1+$bits(seg_cmd_t)-1:0] seg_in_q;
  logic [             TOK_W-1:0] tok_in_q;
  logic                          tok_out_ready_q;
  logic [          HTB_IN_W-1:0] htb_in_q;
  logic                          halt_stopped_q;
  logic [          DBG_IN_W-1:0] dbg_in_q;

  always_ff @(posedge clk_i) begin
    rst_q           <= rst_ni;
    seg_in_q        <= seg_in_i;
    tok_in_q        <= tok_in_i;
    tok_out_ready_q <= tok_out_ready_i;
    htb_in_q        <= htb_in_i;
    halt_stopped_q  <= halt_stopped_i;
    dbg_in_q        <= dbg_in_i;
  end

  assign {seg_if.valid, seg_if.cmd} = seg_in_q;
  assign {
    tok_in_if.valid, tok_in_if.tok, tok_in_if.count, tok_in_if.eob, tok_in_if.cred, tok_in_if.last
  } = tok_in_q;
  assign tok_out_if.ready = tok_out_ready_q;
  assign {htb_if.req_ready, htb_if.hist_rd_en, htb_if.hist_rd_idx, htb_if.hist_done} = htb_in_q;
  assign halt_if.stopped = halt_stopped_q;
  assign {dbg_if.req_valid, dbg_if.req_addr} = dbg_in_q;

  always_ff @(posedge clk_i) begin
    seg_ready_o <= seg_if.ready;
    tok_in_ready_o <= tok_in_if.ready;
    tok_out_o <= {
      tok_out_if.valid,
      tok_out_if.tok,
      tok_out_if.count,
      tok_out_if.eob,
      tok_out_if.cred,
      tok_out_if.last
    };
    htb_out_o <= {
      htb_if.req_valid, htb_if.req_huff, htb_if.req_first, htb_if.req_src_bytes, htb_if.hist_rd_data
    };
    dbg_out_o <= {dbg_if.req_ready, dbg_if.rsp_valid, dbg_if.rsp_data, dbg_if.rsp_err};
  end

  amp_tokbuf #(
    .N_TOK(N_TOK),
    .DEPTH(DEPTH)
  ) u_tokbuf (
    .clk_i   (clk_i),
    .rst_ni  (rst_q),
    .seg     (seg_if),
    .tok_in  (tok_in_if),
    .tok_out (tok_out_if),
    .htb     (htb_if),
    .htb_res (htb_if),
    .halt_mon(halt_if),
    .dbg_hist(dbg_if)
  );
endmodule : amp_syn_tokbuf
