// amp_ilane_dhdr_chk: checker of the inflate lane's dynamic header decoder, bound into every
// amp_ilane_dhdr (passive). A code-length symbol takes two cycles, its match and its take: the
// match consumes nothing and ends nothing (no consumption, done, failure or suspend); a take
// only follows a match, and the window it consumes from is the window of that match (its first
// 16 bits unchanged); a take consumes at most one code with its extra bits (7 + 7 bits), and
// every consumption of the decoder is at most the bits present. Covers: takes of a symbol 16,
// of a symbol 17 or 18, and a take that fails or suspends.
module amp_ilane_dhdr_chk
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  // Window and consumption
  input logic [      15:0] bits_i,
  input logic [BCNT_W-1:0] bcnt_i,
  input logic [       4:0] cons_o,
  // Results
  input logic              done_o,
  input logic              fail_o,
  input logic              susp_o,
  // States of the code-length symbols
  input logic              in_match,
  input logic              in_take,
  input logic              in_rep,
  // The take's decision: a symbol 16, a symbol 17 or 18
  input logic              take_rep,
  input logic              take_zeros
);
  localparam int unsigned MAX_SYM_BITS = 14;

  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;

  assign chk_off = !rst_ni || ($realtime == 0.0);

  a_match_quiet :
  assert property (@(posedge clk_i) disable iff (chk_off)
    in_match |-> ((cons_o == '0) && !done_o && !fail_o && !susp_o));
  a_take_after_match :
  assert property (@(posedge clk_i) disable iff (chk_off) in_take |-> $past(in_match));
  a_take_window :
  assert property (@(posedge clk_i) disable iff (chk_off) in_take |-> (bits_i == $past(bits_i)));
  a_take_bits :
  assert property (@(posedge clk_i) disable iff (chk_off)
    in_take |-> (32'(cons_o) <= MAX_SYM_BITS));
  a_rep_after_take :
  assert property (@(posedge clk_i) disable iff (chk_off) in_rep |-> ($past(
      in_rep
  ) || $past(
      in_take && take_rep
  )));
  a_cons_present :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cons_o) <= 32'(bcnt_i));

  c_take_rep :
  cover property (@(posedge clk_i) disable iff (chk_off) in_take && take_rep);
  c_take_zeros :
  cover property (@(posedge clk_i) disable iff (chk_off) in_take && take_zeros);
  c_take_fail :
  cover property (@(posedge clk_i) disable iff (chk_off) in_take && fail_o);
  c_take_susp :
  cover property (@(posedge clk_i) disable iff (chk_off) in_take && susp_o);
endmodule : amp_ilane_dhdr_chk
