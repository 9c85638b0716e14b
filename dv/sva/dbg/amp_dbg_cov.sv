// amp_dbg_cov: functional coverage of the debug and performance unit (amp_dbg), passive; no
// assertions. Covergroups: the target of every debug read started while halted (hash table,
// histogram, code table, compression history, inflate history), the kind of every event trace
// trigger that fires (queue, job ID, error), and the halt mode of every step taken while
// halted (job, block). Cover properties: a counter overflow and a job trace record dropped.
// Test plan: "Debug and performance unit".
module amp_dbg_cov
  import amp_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  // Halt, step and debug reads
  input halt_mode_e        mode,
  input logic              halted,
  input logic              step,
  input logic              rd_start,
  input logic       [ 3:0] rd_target,
  // Event trace trigger
  input logic              trig_fire,
  input logic       [ 1:0] trig_kind,
  // Counter overflow event, job trace drops
  input logic              ovf_evt,
  input logic       [15:0] jt_drops
);
  covergroup cg_dbg_read @(posedge clk_i iff (rst_ni && rd_start && halted));
    cp_target: coverpoint rd_target {
      bins hash = {DRT_HASH};
      bins hist = {DRT_HIST};
      bins code = {DRT_CODE};
      bins chist = {DRT_CHIST};
      bins ihist = {DRT_IHIST};
    }
  endgroup

  covergroup cg_dbg_trigger @(posedge clk_i iff (rst_ni && trig_fire));
    cp_kind: coverpoint trig_kind {bins queue = {2'd1}; bins job_id = {2'd2}; bins error = {2'd3};}
  endgroup

  covergroup cg_dbg_step @(posedge clk_i iff (rst_ni && step && halted));
    cp_mode: coverpoint mode {bins job = {HALT_JOB}; bins block = {HALT_BLOCK};}
  endgroup

  cg_dbg_read    cg_dbg_read_i = new();
  cg_dbg_trigger cg_dbg_trigger_i = new();
  cg_dbg_step    cg_dbg_step_i = new();

  c_counter_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovf_evt);
  c_jtrace_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jt_drops != '0);
endmodule : amp_dbg_cov
