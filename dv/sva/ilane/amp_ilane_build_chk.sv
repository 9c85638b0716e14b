// amp_ilane_build_chk: checker of the code-length store's read port of the inflate lane's table
// builder, bound into every amp_ilane_build (passive). The store has one read port, which the
// build's walk uses while a build runs; a code-length read (the context save) is answered from
// the address it asks only while the builder is idle, and the reply comes one cycle after the
// read. A build request is taken while the builder is idle, and the build's walk may take the
// port from the next cycle on, so a read in the cycle of a request is not served either.
// Cover: a code-length read.
module amp_ilane_build_chk (
  input logic clk_i,
  input logic rst_ni,
  // Code-length read (context save)
  input logic len_re_i,
  // Build requests and the builder's idle state
  input logic req_fix_i,
  input logic req_dyn_i,
  input logic idle_o
);
  logic chk_off;
  logic req_any;

  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  assign chk_off = !rst_ni || ($realtime == 0.0);
  assign req_any = req_fix_i || req_dyn_i;

  // Inflate lane page, "Code-length store and table build": the store is read by the context
  // save only while the builder is idle and takes no build request, so the read is served at
  // the index it asks (a read during a build is answered from the walk's index).
  a_build_len_rd_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) len_re_i |-> idle_o && !req_any);

  c_build_len_rd :
  cover property (@(posedge clk_i) disable iff (chk_off) len_re_i);
endmodule : amp_ilane_build_chk
