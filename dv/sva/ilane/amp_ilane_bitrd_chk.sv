// amp_ilane_bitrd_chk: checker of the inflate lane's bit reader, bound into every
// amp_ilane_bitrd (passive). The registered count and flags: bcnt_o equals a count kept here from
// the appended chunks and the whole consumption cons_i (not from the reader's split of it), and
// each flag equals its compare of bcnt_o. The consumption's parts: cons_i = cons_lb_i +
// cons_late_i, cons_late_i = cons_late1_i + cons_late2_i, cons_lb_i whole bytes, at most the
// count and never with a late part. The buffer: the head register equals the first bits of the
// buffer less its late bits, and every buffer bit at and above bcnt_q + fine_q is zero.
module amp_ilane_bitrd_chk
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 clr_i,
  input logic                 ld_i,
  input logic [          5:0] ld_cnt_i,
  // Chunks
  input logic                 ck_append,
  input logic [     NB_W-1:0] ck_nbytes_i,
  // Consumption
  input logic [   CONS_W-1:0] cons_i,
  input logic [   CONS_W-1:0] cons_lb_i,
  input logic [   LATE_W-1:0] cons_late_i,
  input logic [  LATE1_W-1:0] cons_late1_i,
  input logic [  LATE2_W-1:0] cons_late2_i,
  // Registers and outputs of the reader
  input logic [   BCNT_W-1:0] bcnt_o,
  input logic                 ge_loop_o,
  input logic                 ge_step_o,
  input logic [     BB_W-1:0] bb_q,
  input logic [   LATE_W-1:0] fine_q,
  input logic [LOOP_BITS-1:0] head_q
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic                   chk_off;
  logic                   cnt_ok_q;
  int unsigned            cnt_q;
  logic        [BB_W-1:0] bb_fine;

  assign chk_off = !rst_ni || ($realtime == 0.0);
  assign bb_fine = bb_q >> fine_q;

  // Reference count: valid only from a reset, clear or load on (the bench starts from random
  // state).
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      cnt_q    <= 0;
      cnt_ok_q <= 1'b1;
    end else if (ld_i) begin
      cnt_q    <= 32'(ld_cnt_i);
      cnt_ok_q <= 1'b1;
    end else begin
      cnt_q <= cnt_q + (ck_append ? 8 * 32'(ck_nbytes_i) : 0) - 32'(cons_i);
    end
  end

  a_bcnt_ref :
  assert property (@(posedge clk_i) disable iff (chk_off || !cnt_ok_q) 32'(bcnt_o) == cnt_q);
  a_ge_loop :
  assert property (@(posedge clk_i) disable iff (chk_off) ge_loop_o == (32'(bcnt_o) >= LOOP_BITS));
  a_ge_step :
  assert property (@(posedge clk_i) disable iff (chk_off) ge_step_o == (32'(bcnt_o) >= STEP_BITS));
  a_cons_parts :
  assert property (@(posedge clk_i) disable iff (chk_off)
    32'(cons_i) == 32'(cons_lb_i) + 32'(cons_late_i));
  a_late_parts :
  assert property (@(posedge clk_i) disable iff (chk_off)
    32'(cons_late_i) == 32'(cons_late1_i) + 32'(cons_late2_i));
  a_cons_early_or_late :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (cons_lb_i != '0) |-> (cons_late_i == '0));
  a_cons_lb_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (cons_lb_i[2:0] == 3'b000) && (32'(cons_lb_i) <= 32'(bcnt_o)));
  a_head_exact :
  assert property (@(posedge clk_i) disable iff (chk_off) head_q == bb_fine[LOOP_BITS-1:0]);
  a_zero_above_count :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (32'(bcnt_o) + 32'(fine_q) <= BB_W) && ((bb_fine >> bcnt_o) == '0));
endmodule : amp_ilane_bitrd_chk
