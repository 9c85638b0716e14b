// amp_ilane_rdord_chk: checker of the inflate lane's read order, bound into every amp_ilane
// (passive). The source read port and the context read port are never busy together: while
// the context port presents a command or is not idle (a restore or a history load holds or may
// ask for read credits), the source port presents no command and is idle, and the reverse.
// The lane relies on it for progress: the source's bursts drain only as the decoder runs, the
// decoder waits for the restore or load, and on bring-up the context port has no reserved read
// credit (read DMA page, "Read credits and waits"). A load starts only with the source port
// idle. Covers: a zlib load after the FLG peek, a raw load, a restore.
module amp_ilane_rdord_chk (
  input logic clk_i,
  input logic rst_ni,
  // Source read port
  input logic src_cmd_valid,
  input logic src_idle,
  // Context read port
  input logic ctx_cmd_valid,
  input logic ctx_idle,
  // History load start, and whether it follows a peek of FLG (zlib with FDICT)
  input logic ld_start,
  input logic ld_after_peek,
  // Restore start
  input logic rs_start
);
  logic chk_off;
  logic src_busy;
  logic ctx_busy;

  assign chk_off  = !rst_ni || ($realtime == 0.0);
  assign src_busy = src_cmd_valid || !src_idle;
  assign ctx_busy = ctx_cmd_valid || !ctx_idle;

  a_rdord_excl :
  assert property (@(posedge clk_i) disable iff (chk_off) !(src_busy && ctx_busy));
  a_rdord_load_src_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) ld_start |-> !src_busy);
  a_rdord_restore_src_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) rs_start |-> !src_busy);

  c_rdord_zlib_load :
  cover property (@(posedge clk_i) disable iff (chk_off) ld_start && ld_after_peek);
  c_rdord_raw_load :
  cover property (@(posedge clk_i) disable iff (chk_off) ld_start && !ld_after_peek);
  c_rdord_restore :
  cover property (@(posedge clk_i) disable iff (chk_off) rs_start);
endmodule : amp_ilane_rdord_chk
