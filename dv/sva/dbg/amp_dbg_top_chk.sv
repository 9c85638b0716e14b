// amp_dbg_top_chk: bound at amp_top, passive; checks the debug and performance unit's halt,
// step and debug read nets as amp_top connects them to the queue manager and the lanes.
// Per lane: amp_dbg_halt_chk on enc_halt[l] and ilane_halt[l]; amp_dbg_rd_chk on dbg_hash,
// dbg_chist, dbg_hist, dbg_code (compression lanes) and dbg_ihist (inflate lanes), a new read
// request allowed only while every lane's halt port reports stopped. Over all ports: at most one
// debug read request at a time (the unit runs one debug read). Dispatch: dispatch_step is a
// one-cycle pulse, only while dispatch_halt is high; both known.
module amp_dbg_top_chk #(
  parameter int unsigned NUM_CLANES = 4,
  parameter int unsigned NUM_ILANES = 2
) (
  input logic    clk_i,
  input logic    rst_ni,
  // Queue manager dispatch halt and step
  input logic    dispatch_halt,
  input logic    dispatch_step,
  // Block-boundary halt ports of the encoders and inflate lanes
  amp_halt_if.mon  enc_halt  [NUM_CLANES],
  amp_halt_if.mon  ilane_halt[NUM_ILANES],
  // Debug read ports
  amp_dbgrd_if.mon dbg_hash  [NUM_CLANES],
  amp_dbgrd_if.mon dbg_chist [NUM_CLANES],
  amp_dbgrd_if.mon dbg_hist  [NUM_CLANES],
  amp_dbgrd_if.mon dbg_code  [NUM_CLANES],
  amp_dbgrd_if.mon dbg_ihist [NUM_ILANES]
);
  localparam int unsigned NUM_RD = 4 * NUM_CLANES + NUM_ILANES;

  logic [NUM_CLANES-1:0] enc_stopped;
  logic [NUM_ILANES-1:0] ilane_stopped;
  logic [    NUM_RD-1:0] rd_req;
  logic                  all_stopped;

  assign all_stopped = &enc_stopped && &ilane_stopped;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_clane
    assign enc_stopped[l] = enc_halt[l].stopped;
    assign rd_req[4*l+0]  = dbg_hash[l].req_valid;
    assign rd_req[4*l+1]  = dbg_chist[l].req_valid;
    assign rd_req[4*l+2]  = dbg_hist[l].req_valid;
    assign rd_req[4*l+3]  = dbg_code[l].req_valid;

    amp_dbg_halt_chk u_enc_halt_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .halt   (enc_halt[l].halt),
      .step   (enc_halt[l].step),
      .stopped(enc_halt[l].stopped)
    );
    amp_dbg_rd_chk u_hash_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_valid(dbg_hash[l].req_valid),
      .req_ready(dbg_hash[l].req_ready),
      .req_addr (dbg_hash[l].req_addr),
      .rsp_valid(dbg_hash[l].rsp_valid),
      .rsp_err  (dbg_hash[l].rsp_err),
      .halt_ok  (all_stopped)
    );
    amp_dbg_rd_chk u_chist_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_valid(dbg_chist[l].req_valid),
      .req_ready(dbg_chist[l].req_ready),
      .req_addr (dbg_chist[l].req_addr),
      .rsp_valid(dbg_chist[l].rsp_valid),
      .rsp_err  (dbg_chist[l].rsp_err),
      .halt_ok  (all_stopped)
    );
    amp_dbg_rd_chk u_hist_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_valid(dbg_hist[l].req_valid),
      .req_ready(dbg_hist[l].req_ready),
      .req_addr (dbg_hist[l].req_addr),
      .rsp_valid(dbg_hist[l].rsp_valid),
      .rsp_err  (dbg_hist[l].rsp_err),
      .halt_ok  (all_stopped)
    );
    amp_dbg_rd_chk u_code_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_valid(dbg_code[l].req_valid),
      .req_ready(dbg_code[l].req_ready),
      .req_addr (dbg_code[l].req_addr),
      .rsp_valid(dbg_code[l].rsp_valid),
      .rsp_err  (dbg_code[l].rsp_err),
      .halt_ok  (all_stopped)
    );
  end : g_clane

  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_ilane
    assign ilane_stopped[l]       = ilane_halt[l].stopped;
    assign rd_req[4*NUM_CLANES+l] = dbg_ihist[l].req_valid;

    amp_dbg_halt_chk u_ilane_halt_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .halt   (ilane_halt[l].halt),
      .step   (ilane_halt[l].step),
      .stopped(ilane_halt[l].stopped)
    );
    amp_dbg_rd_chk u_ihist_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_valid(dbg_ihist[l].req_valid),
      .req_ready(dbg_ihist[l].req_ready),
      .req_addr (dbg_ihist[l].req_addr),
      .rsp_valid(dbg_ihist[l].rsp_valid),
      .rsp_err  (dbg_ihist[l].rsp_err),
      .halt_ok  (all_stopped)
    );
  end : g_ilane

  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_req));
  a_dispatch_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dispatch_halt, dispatch_step}
  ));
  a_dispatch_step_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_step |-> dispatch_halt);
  a_dispatch_step_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_step |=> !dispatch_step);
endmodule : amp_dbg_top_chk
