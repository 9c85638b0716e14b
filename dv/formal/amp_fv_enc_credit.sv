// amp_fv_enc_credit: formal harness of the encoder's side of the per-lane table credit
// (amp_enc_tbl; SymbiYosys, enc_credit.sby). Written from the table builder page ("Table
// credit") and the module header. The other parties are modelled by their contracts, assumed
// here and checked in simulation by their SVA twins: the token buffer requests only while
// P + H < 2 (P: requests without their res beat, H: results whose block is not released); the
// builder presents a result only for a pending request, as res, then (BT_DYNAMIC) tbl beats up
// to symbol 315, then hdr beats up to hdr_last (any number of tbl and hdr beats: more than the
// builder sends); the sequencer pops block types in order (a dynamic one only with a loaded
// table, taking it), frees the half of a dynamic block it started, and a block is released
// only after its type was popped and, for a dynamic block, its half freed (the encoder's
// token-port rule). The RAMs are the wrappers' behavioural models (no property reads their
// data). Lookups and debug reads are idle.
// Properties (SVA twins: f_res_taken, f_tbl_taken, f_hdr_taken in amp_tokbuf_htb_chk;
// f_halves_pending, f_queue_pending in amp_tokbuf_credit_chk; f_alloc_held, f_typeq_held in
// amp_enc_htb_chk): no result beat waits; P plus the halves allocated and P plus the type-queue
// level are at most 2; halves allocated and type entries at most H. f_state_* are the
// inductive invariants (the loader's state against the builder model and the block entries).
module amp_fv_enc_credit
  import amp_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  // Token buffer: a request handshake; a block release
  input logic                    req_i,
  input logic                    rel_i,
  // Builder
  input logic                    res_valid_i,
  input logic [             1:0] res_btype_i,
  input logic                    tbl_valid_i,
  input logic [   HTB_IDX_W-1:0] tbl_sym_i,
  input logic [MAX_CODE_LEN-1:0] tbl_code_i,
  input logic [             3:0] tbl_len_i,
  input logic                    hdr_valid_i,
  input logic [   HTB_HDR_W-1:0] hdr_bits_i,
  input logic [             5:0] hdr_nbits_i,
  input logic                    hdr_last_i,
  // Sequencer
  input logic                    bt_pop_i,
  input logic                    tbl_free_i
);
  localparam int unsigned N_TOK = 4;
  // Loader states of amp_enc_tbl (its ld_state_e encodings), for the invariants
  localparam logic [2:0] LD_TBL = 3'd2;
  localparam logic [2:0] LD_HDR = 3'd3;

  amp_htb_if htb (.clk_i(clk_i));
  amp_dbgrd_if dbg (.clk_i(clk_i));

  logic                               bt_valid;
  logic [      1:0]                   bt_type;
  logic                               tbl_avail;
  logic                               tbl_take;
  logic                               use_half;
  logic [      5:0]                   hdr_words;
  logic [      6:0]                   hdr_lastbits;
  logic [     14:0]                   eob_code;
  logic [      3:0]                   eob_len;
  logic [     63:0]                   hdr_rdata;
  logic [N_TOK-1:0][MAX_CODE_LEN+3:0] lk_ll;
  logic [N_TOK-1:0][MAX_CODE_LEN+3:0] lk_d;

  assign htb.res_valid = res_valid_i;
  assign htb.res_btype = res_btype_i;
  assign htb.tbl_valid = tbl_valid_i;
  assign htb.tbl_sym = tbl_sym_i;
  assign htb.tbl_code = tbl_code_i;
  assign htb.tbl_len = tbl_len_i;
  assign htb.hdr_valid = hdr_valid_i;
  assign htb.hdr_bits = hdr_bits_i;
  assign htb.hdr_nbits = hdr_nbits_i;
  assign htb.hdr_last = hdr_last_i;
  assign dbg.req_valid = 1'b0;
  assign dbg.req_addr = '0;
  assign tbl_take = bt_pop_i && (bt_type == BT_DYNAMIC);

  amp_enc_tbl #(
    .N_TOK(N_TOK)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .htb           (htb),
    .bt_valid_o    (bt_valid),
    .bt_type_o     (bt_type),
    .bt_pop_i      (bt_pop_i),
    .tbl_avail_o   (tbl_avail),
    .tbl_take_i    (tbl_take),
    .tbl_free_i    (tbl_free_i),
    .use_half_o    (use_half),
    .hdr_words_o   (hdr_words),
    .hdr_lastbits_o(hdr_lastbits),
    .eob_code_o    (eob_code),
    .eob_len_o     (eob_len),
    .hdr_re_i      (1'b0),
    .hdr_word_i    ('0),
    .hdr_rdata_o   (hdr_rdata),
    .lk_re_i       (1'b0),
    .lk_half_i     (1'b0),
    .lk_ll_i       ('0),
    .lk_d_i        ('0),
    .lk_ll_o       (lk_ll),
    .lk_d_o        (lk_d),
    .dbg_ok_i      (1'b0),
    .dbg           (dbg)
  );

  logic f_init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    f_init_q <= 1'b0;
  end

  logic res_fire;
  logic tbl_fire;
  logic hdr_fire;
  assign res_fire = htb.res_valid && htb.res_ready;
  assign tbl_fire = htb.tbl_valid && htb.tbl_ready;
  assign hdr_fire = htb.hdr_valid && htb.hdr_ready;

  // Builder model: phase of the result on the port.
  typedef enum logic [1:0] {
    B_RES,
    B_TBL,
    B_HDR
  } b_phase_e;
  b_phase_e b_q;

  // Credit: P, and the H blocks in result order (entry 0 oldest) with their type and whether
  // their type was popped and their half freed.
  logic [1:0] p_q;
  logic [1:0] h_q;
  logic [1:0] dyn_q;
  logic [1:0] pop_q;
  logic [1:0] free_q;
  logic [1:0] h_pop;  // this cycle's pop marks this entry
  logic [1:0] h_free;  // this cycle's free marks this entry

  always_comb begin
    h_pop  = '0;
    h_free = '0;
    if (bt_pop_i) begin
      h_pop = !pop_q[0] ? 2'b01 : 2'b10;
    end
    if (tbl_free_i) begin
      h_free = (dyn_q[0] && pop_q[0] && !free_q[0]) ? 2'b01 : 2'b10;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_q <= B_RES;
      p_q <= '0;
      h_q <= '0;
      dyn_q <= '0;
      pop_q <= '0;
      free_q <= '0;
    end else begin
      unique case (b_q)
        B_RES:   if (res_fire && htb.res_btype == BT_DYNAMIC) b_q <= B_TBL;
        B_TBL:   if (tbl_fire && 32'(htb.tbl_sym) == HTB_SYMS - 1) b_q <= B_HDR;
        B_HDR:   if (hdr_fire && htb.hdr_last) b_q <= B_RES;
        default: b_q <= B_RES;
      endcase
      p_q <= p_q + 2'(req_i) - 2'(res_fire);
      begin
        logic [1:0] d;
        logic [1:0] pp;
        logic [1:0] fr;
        logic [1:0] h;
        d  = dyn_q;
        pp = pop_q | h_pop;
        fr = free_q | h_free;
        h  = h_q;
        if (rel_i) begin
          d  = {1'b0, d[1]};
          pp = {1'b0, pp[1]};
          fr = {1'b0, fr[1]};
          h  = h - 1'b1;
        end
        if (res_fire) begin
          d[h]  = (htb.res_btype == BT_DYNAMIC);
          pp[h] = 1'b0;
          fr[h] = 1'b0;
          h     = h + 1'b1;
        end
        dyn_q  <= d;
        pop_q  <= pp;
        free_q <= fr;
        h_q    <= h;
      end
    end
  end

  // Environment
  always_comb begin
    if (f_init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !f_init_q) begin
      // Token buffer
      if (req_i) assume (3'(p_q) + 3'(h_q) < 3'd2);
      if (rel_i) assume (h_q != '0 && pop_q[0] && (!dyn_q[0] || free_q[0]));
      // Builder
      if (htb.res_valid) assume (b_q == B_RES && p_q != '0);
      if (htb.tbl_valid) assume (b_q == B_TBL);
      if (htb.hdr_valid) assume (b_q == B_HDR);
      // Sequencer: types in order, a dynamic block with its loaded table; the half of the
      // oldest dynamic block started and not ended.
      if (bt_pop_i) begin
        assume (bt_valid && (bt_type != BT_DYNAMIC || tbl_avail));
        assume ((h_pop & ~(pop_q)) != '0 && (h_pop & ({1'b0, h_q == 2'd2} | 2'b01)) != '0);
      end
      if (tbl_free_i) begin
        assume ((h_free & dyn_q & pop_q & ~free_q & {h_q == 2'd2, h_q != '0}) != '0);
        assume (!(h_free[1] && dyn_q[0] && !free_q[0]));
      end
    end
  end

  // Invariants
  logic [1:0] alloc;
  logic [1:0] unpopped;
  logic [1:0] held;
  always_comb begin
    held = {h_q == 2'd2, h_q != '0};
    alloc = 2'(held[0] && dyn_q[0] && !free_q[0]) + 2'(held[1] && dyn_q[1] && !free_q[1]);
    unpopped = 2'(held[0] && !pop_q[0]) + 2'(held[1] && !pop_q[1]);
  end

  always_comb begin
    if (rst_ni && !f_init_q) begin
      f_state_entries :
      assert (h_q <= 2'd2 && 3'(p_q) + 3'(h_q) <= 3'd2 && (pop_q & ~held) == '0 &&
                                (free_q & ~(pop_q & dyn_q)) == '0 &&
                                !(held[1] && pop_q[1] && !pop_q[0]));
      f_state_counts : assert (u_dut.alloc_cnt_q == alloc && u_dut.bt_level == unpopped);
      f_state_loader :
      assert ((b_q == B_TBL) == (u_dut.ld_state_q == LD_TBL) &&
                               (b_q == B_HDR) == (u_dut.ld_state_q == LD_HDR));
      f_res_taken : assert (!htb.res_valid || htb.res_ready);
      f_tbl_taken : assert (!htb.tbl_valid || htb.tbl_ready);
      f_hdr_taken : assert (!htb.hdr_valid || htb.hdr_ready);
      f_halves_pending : assert (3'(p_q) + 3'(u_dut.alloc_cnt_q) <= 3'd2);
      f_queue_pending : assert (3'(p_q) + 3'(u_dut.bt_level) <= 3'd2);
      f_alloc_held : assert (u_dut.alloc_cnt_q <= h_q);
      f_typeq_held : assert (u_dut.bt_level <= h_q);
    end
  end
endmodule : amp_fv_enc_credit
