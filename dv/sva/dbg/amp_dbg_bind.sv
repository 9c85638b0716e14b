// Binds the debug and performance unit's checkers at amp_top, where its halt, step and debug
// read nets meet the queue manager and the lanes (the interface arrays enc_halt, ilane_halt and
// dbg_*, and dispatch_halt / dispatch_step). Reset: the synchronized core reset. Parameters and
// signals resolve in amp_top's scope. Bind directives only; compile after the checkers.
bind amp_top amp_dbg_top_chk #(
  .NUM_CLANES(NUM_CLANES),
  .NUM_ILANES(NUM_ILANES)
) u_amp_dbg_top_chk (
  .clk_i        (core_clk_i),
  .rst_ni       (core_rst_n),
  .dispatch_halt(dispatch_halt),
  .dispatch_step(dispatch_step),
  .enc_halt     (enc_halt),
  .ilane_halt   (ilane_halt),
  .dbg_hash     (dbg_hash),
  .dbg_chist    (dbg_chist),
  .dbg_hist     (dbg_hist),
  .dbg_code     (dbg_code),
  .dbg_ihist    (dbg_ihist)
);

// The debug window of the register file at the debug unit's register port: handshake and one
// outstanding access (the register file's checker of the queue window, reused).
bind amp_dbg amp_csr_if_chk u_amp_dbg_csr_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .req_valid(csr.req_valid),
  .req_ready(csr.req_ready),
  .req_we   (csr.req_we),
  .req_addr (csr.req_addr),
  .req_wdata(csr.req_wdata),
  .req_wstrb(csr.req_wstrb),
  .rsp_valid(csr.rsp_valid)
);
