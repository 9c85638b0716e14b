// amp_dbg_halt_chk: bound checker of one block-boundary halt port (amp_halt_if) between the
// debug and performance unit and a lane (encoder or inflate lane), passive.
// Checks: halt, step and stopped known; step is a one-cycle pulse, raised only while halt is
// high and the lane is stopped.
module amp_dbg_halt_chk (
  input logic clk_i,
  input logic rst_ni,
  input logic halt,
  input logic step,
  input logic stopped
);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({halt, step, stopped}));
  a_step_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> halt && stopped);
  a_step_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step |=> !step);
endmodule : amp_dbg_halt_chk
