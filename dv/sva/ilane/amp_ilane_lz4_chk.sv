// amp_ilane_lz4_chk: checker of the inflate lane's LZ4 parser, bound into every amp_ilane_lz4
// (passive). Consumption: whole bytes, at most the window, early and late parts never both
// non-zero, nothing while idle or ended. Commands: pushed only with room in the FIFO (its
// registered level); a copy with a distance of 1 to 32,768 and not above the bytes produced
// before it, and a length of 3 to 258; a literal command of 1 to 16 bytes; at most one end
// command per job and no command after it. Order: while a copy is pending, the only push is that
// copy or the end command that replaces it. Cover points: a copy part of a match longer than a
// command, a pending copy pushed beside a token, each error code.
module amp_ilane_lz4_chk
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              clr_i,
  input logic              idle,
  input logic [BCNT_W-1:0] bcnt_i,
  input logic [CONS_W-1:0] cons_o,
  input logic [CONS_W-1:0] cons_lb_o,
  input logic [LATE_W-1:0] cons_late_o,
  input logic [CMDL_W-1:0] cmd_level_i,
  input logic              cmd_valid_o,
  input cmd_t              cmd_o,
  input logic              pend_q,
  input logic              pend_push,
  input logic              mcpy,
  input logic              tok,
  input logic [      16:0] prod_q,
  input logic              rec_set,
  input logic [       7:0] rec_err_d
);
  logic         chk_off;
  logic         ended_q;
  copy_fields_t cf;

  assign chk_off = !rst_ni || ($realtime == 0.0);
  assign cf = copy_fields_t'(cmd_o.data[$bits(copy_fields_t)-1:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      ended_q <= 1'b0;
    end else if (cmd_valid_o && (cmd_o.kind == CMD_END)) begin
      ended_q <= 1'b1;
    end
  end

  a_cons_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off) cons_o[2:0] == 3'b000);
  a_cons_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cons_o) <= 32'(bcnt_i));
  a_cons_parts :
  assert property (@(posedge clk_i) disable iff (chk_off)
    !((cons_lb_o != '0) && (cons_late_o != '0)));
  a_cons_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) (idle || ended_q) |-> (cons_o == '0));
  a_push_room :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid_o |-> (cmd_level_i < CMDL_W'(CMD_DEPTH)));
  a_push_after_end :
  assert property (@(posedge clk_i) disable iff (chk_off || clr_i) cmd_valid_o |-> !ended_q);
  a_copy_fields :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (cmd_valid_o && (cmd_o.kind == CMD_COPY)) |->
      ((cf.distance != '0) && (32'(cf.distance) <= 32'(IHIST_BYTES)) &&
       (17'(cf.distance) <= prod_q) && (cf.len >= 9'd3) && (cf.len <= 9'd258)));
  a_lit_fields :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (cmd_valid_o && (cmd_o.kind == CMD_LIT)) |-> ((cmd_o.n != '0) && (cmd_o.n <= NB_W'(16))));
  a_kinds :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid_o |-> (cmd_o.kind inside {CMD_LIT, CMD_COPY, CMD_END}));
  a_pend_first :
  assert property (@(posedge clk_i) disable iff (chk_off) (cmd_valid_o && pend_q) |-> pend_push);

  c_mcpy :
  cover property (@(posedge clk_i) disable iff (chk_off) mcpy && cmd_valid_o);
  c_pend_tok :
  cover property (@(posedge clk_i) disable iff (chk_off) pend_push && tok && (cons_o != '0));
  c_err_zero :
  cover property (@(posedge clk_i) disable iff (chk_off) rec_set && (rec_err_d == 8'h50));
  c_err_far :
  cover property (@(posedge clk_i) disable iff (chk_off) rec_set && (rec_err_d == 8'h51));
  c_err_trunc :
  cover property (@(posedge clk_i) disable iff (chk_off) rec_set && (rec_err_d == 8'h52));
  c_err_end :
  cover property (@(posedge clk_i) disable iff (chk_off) rec_set && (rec_err_d == 8'h53));
  c_err_len :
  cover property (@(posedge clk_i) disable iff (chk_off) rec_set && (rec_err_d == 8'h54));
endmodule : amp_ilane_lz4_chk
