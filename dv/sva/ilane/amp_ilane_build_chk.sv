// amp_ilane_build_chk: checker of the code-length store's read port of the inflate lane's table
// builder, bound into every amp_ilane_build (passive). The store has one read port, which a
// build's walk reads while the build runs; a code-length read (the context save) is answered
// from the index it asks, one cycle later, only while the builder is idle. So a read is
// presented only while idle_o is high and no build request (req_fix_i, req_dyn_i, taken while
// idle) is presented in the same cycle: the save has the port only while no build runs or
// starts. Cover: a code-length read.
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

  // Inflate lane page, "Code-length store and table build": the context save reads the store
  // only while the builder is idle and takes no build request, so that the read is served at
  // the index it asks (during a build the port serves the walk).
  a_build_len_rd_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) len_re_i |-> idle_o && !req_any);

  c_build_len_rd :
  cover property (@(posedge clk_i) disable iff (chk_off) len_re_i);
endmodule : amp_ilane_build_chk
