// amp_tokbuf_credit_chk: checker of the per-lane table credit where its three parties meet,
// bound into amp_top (passive; the lanes' ports and encoder loaders are reached by upward
// hierarchical names from amp_top: htb_lane, blk_tok and g_clane[l].u_enc.u_tbl). Written
// from the table builder page ("Table credit", "Checks for the bound checkers"). Per lane,
// with P the requests taken whose res beat has not been taken: P plus the encoder's table
// halves allocated is at most 2, and P plus its block-type queue level is at most 2 (the SVA
// twins of f_halves_pending and f_queue_pending of the formal proof dv/formal/enc_credit.sby);
// after a tok handshake with eob and cred, the next tok handshake (the block's release) comes
// only after the encoder has popped the type entry of every block whose eob beat it took and
// freed the half of each such dynamic block (the token-port hold, assumed by that proof).
// Checked while the lane's token buffer and encoder and the builder are all out of reset.
// Covers: a release, a dynamic block released.
module amp_tokbuf_credit_chk
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES = 4
) (
  input logic                  clk_i,
  // Resets of the builder and of each lane's token buffer and encoder
  input logic                  htb_rst_ni,
  input logic [NUM_CLANES-1:0] tokbuf_rst_ni,
  input logic [NUM_CLANES-1:0] enc_rst_ni
);
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    logic run;
    logic req_fire;
    logic res_fire;
    logic to_fire;
    logic to_end;  // a tok handshake with eob of a block that holds a credit
    logic bt_pop;
    logic bt_dyn;
    logic tbl_free;
    logic [1:0] alloc_cnt;
    logic [1:0] bt_level;
    int unsigned p_q;
    logic rel_pend_q;  // the last tok handshake ended a block with a credit
    // Types popped whose block's eob beat has not been taken at the token port, oldest first
    logic popq_q[4];
    int unsigned popq_n_q;
    int unsigned owed_pop_q;  // blocks whose eob beat was taken before their type was popped
    int unsigned dyn_ended_q;  // dynamic blocks whose eob beat was taken
    int unsigned freed_q;  // halves freed

    assign run       = tokbuf_rst_ni[l] && enc_rst_ni[l] && htb_rst_ni;
    assign req_fire  = htb_lane[l].req_valid && htb_lane[l].req_ready;
    assign res_fire  = htb_lane[l].res_valid && htb_lane[l].res_ready;
    assign to_fire   = blk_tok[l].valid && blk_tok[l].ready;
    assign to_end    = to_fire && blk_tok[l].eob && blk_tok[l].cred;
    assign bt_pop    = g_clane[l].u_enc.u_tbl.bt_pop_i;
    assign bt_dyn    = (g_clane[l].u_enc.u_tbl.bt_type_o == BT_DYNAMIC);
    assign tbl_free  = g_clane[l].u_enc.u_tbl.tbl_free_i;
    assign alloc_cnt = g_clane[l].u_enc.u_tbl.alloc_cnt_q;
    assign bt_level  = g_clane[l].u_enc.u_tbl.bt_level;

    always_ff @(posedge clk_i) begin
      if (!run) begin
        p_q         <= 0;
        rel_pend_q  <= 1'b0;
        popq_n_q    <= 0;
        owed_pop_q  <= 0;
        dyn_ended_q <= 0;
        freed_q     <= 0;
      end else begin
        logic        q    [4];
        int unsigned n;
        int unsigned owed;
        int unsigned dyn;
        p_q <= p_q + 32'(req_fire) - 32'(res_fire && p_q != 0);
        if (to_fire) begin
          rel_pend_q <= to_end;
        end
        q    = popq_q;
        n    = popq_n_q;
        owed = owed_pop_q;
        dyn  = dyn_ended_q;
        if (bt_pop) begin
          if (owed != 0) begin
            // Popped after its eob beat was taken (a violation at its release).
            owed = owed - 1;
            dyn  = dyn + 32'(bt_dyn);
          end else if (n < 4) begin
            q[n] = bt_dyn;
            n    = n + 1;
          end
        end
        // The block whose eob beat is taken now is the oldest popped type (this cycle's pop
        // included).
        if (to_end) begin
          if (n != 0) begin
            dyn = dyn + 32'(q[0]);
            q[0] = q[1];
            q[1] = q[2];
            q[2] = q[3];
            n    = n - 1;
          end else begin
            owed = owed + 1;
          end
        end
        popq_q      <= q;
        popq_n_q    <= n;
        owed_pop_q  <= owed;
        dyn_ended_q <= dyn;
        freed_q     <= freed_q + 32'(tbl_free);
      end
    end

    a_halves_pending :
    assert property (@(posedge clk_i) disable iff (!run) p_q + 32'(alloc_cnt) <= 2);
    a_queue_pending :
    assert property (@(posedge clk_i) disable iff (!run) p_q + 32'(bt_level) <= 2);
    a_release_after_end :
    assert property (@(posedge clk_i) disable iff (!run)
      to_fire && rel_pend_q |-> owed_pop_q == 0 && dyn_ended_q <= freed_q);
    a_popq_room :
    assert property (@(posedge clk_i) disable iff (!run) popq_n_q <= 3);

    c_release :
    cover property (@(posedge clk_i) disable iff (!run) to_fire && rel_pend_q);
    c_dyn_release :
    cover property (@(posedge clk_i) disable iff (!run) to_fire && rel_pend_q && dyn_ended_q != 0);
  end
endmodule : amp_tokbuf_credit_chk
