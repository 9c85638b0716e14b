// amp_rdma_walker_sva: checker of a read DMA port's command FIFO and gather walker (bound to
// amp_rdma_walker). The command FIFO is popped only when it holds a command; list beats arrive
// only for reserved entries, so the four-entry buffer never overflows; entries leave only when
// held; the sub-command output is stable while it waits. Covers a full entry buffer and a
// gather error end.
module amp_rdma_walker_sva
  import amp_rdma_pkg::*;
(
  input logic    clk_i,
  input logic    rst_ni,
  input logic    flush_i,
  input logic    cmd_pop,
  input logic    cmd_head_valid,
  input logic    list_take,
  input logic [2:0] list_cnt,
  input logic [2:0] ent_cnt_q,
  input logic [2:0] reserved_q,
  input logic    do_entry,
  input logic    do_end,
  input logic    out_load,
  input logic    out_err,  // the sub-command being loaded ends with an error
  input logic    sub_valid_o,
  input logic    sub_ready_i,
  input rd_sub_t sub_o
);
  a_cmd_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_pop |-> cmd_head_valid);
  a_ent_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      list_take |-> 32'(ent_cnt_q) + 32'(list_cnt) - 32'(do_entry) <= RD_GATHER_DEPTH);
  a_ent_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      list_take |-> reserved_q >= list_cnt);
  a_ent_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_entry |-> ent_cnt_q != '0);
  a_ent_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ent_cnt_q) + 32'(reserved_q) <= RD_GATHER_DEPTH);
  a_sub_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      sub_valid_o && !sub_ready_i |=> sub_valid_o && $stable(
      sub_o
  ));
  c_ent_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(ent_cnt_q) == RD_GATHER_DEPTH);
  c_gather_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) do_end && out_load && out_err);
endmodule : amp_rdma_walker_sva
