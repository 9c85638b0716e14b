// amp_htb_cost_chk: checker of the hand-over between the table builder's cost stage and its back
// end, bound into every amp_htb (passive). Written from the unit page (Timing): requests reach
// the cost stage and the back end in request order; a huff = auto request enters the back end
// only with its cost-stage results, a huff = dynamic one may enter as its cost stage starts and
// then takes the results when the cost stage finishes. Checked: results that arrive for the
// back end find it busy and waiting for them; the cost stage never starts the next request
// while the back end's request still waits; the back end never ends or starts its header
// without the results.
module amp_htb_cost_chk (
  input logic clk_i,
  input logic rst_ni,
  input logic c_start_i,      // the cost stage takes P's request
  input logic c_busy_i,       // the cost stage runs a request
  input logic c_done_i,       // the cost stage finishes it
  input logic b_start_i,      // the back end takes P's request
  input logic p_auto_i,       // P's request is huff = auto
  input logic b_pre_ok_i,     // the back end's new request has its results at its start
  input logic b_pre_done_i,   // the back end's request gets its results now
  input logic b_busy_i,       // the back end works on a request
  input logic b_done_i,       // the back end's request ends
  input logic b_hdr_start_i,  // the back end starts its header
  input logic b_pre_have_i    // the back end holds its request's results
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  a_done_busy :
  assert property (@(posedge clk_i) disable iff (chk_off) c_done_i |-> c_busy_i);

  a_pre_done_waits :
  assert property (@(posedge clk_i) disable iff (chk_off)
    b_pre_done_i |-> (b_busy_i && !b_pre_have_i));

  a_start_after_results :
  assert property (@(posedge clk_i) disable iff (chk_off)
    c_start_i |-> (!b_busy_i || b_pre_have_i));

  a_auto_with_results :
  assert property (@(posedge clk_i) disable iff (chk_off) (b_start_i && p_auto_i) |-> b_pre_ok_i);

  a_hdr_with_results :
  assert property (@(posedge clk_i) disable iff (chk_off) b_hdr_start_i |-> b_pre_have_i);

  a_done_with_results :
  assert property (@(posedge clk_i) disable iff (chk_off) b_done_i |-> b_pre_have_i);

  // A huff = dynamic request's cost stage runs while its back end sends its table
  c_overlap :
  cover property (@(posedge clk_i) disable iff (chk_off) b_pre_done_i);
endmodule : amp_htb_cost_chk
