// amp_htb_chk: checker of the Huffman table builder, bound into every amp_htb (passive).
// Written from the amp_htb_if contract and the unit page. Per lane: res, tbl and hdr hold valid
// and payload until ready; a result is res, then for BT_DYNAMIC exactly HTB_SYMS tbl beats with
// tbl_sym 0 .. HTB_SYMS-1 in order, then hdr beats up to one hdr_last; res_btype a block type;
// tbl_code zero above tbl_len; hdr_nbits 1 .. HTB_HDR_W, zero bits above it, HTB_HDR_W on
// every beat but the last. Histogram reads and hist_done only between a
// taken request and its hist_done, reads in ascending order from 0 by HIST_RD_N, hist_done once
// per request after the last read's data cycle. Over the lanes: req_ready and hist_rd_en
// one-hot or zero; results in the order the requests were taken, one result at a time; a lane
// that holds req_valid sees at most NUM_CLANES - 1 requests of other lanes taken first (round
// robin). In the cycle after a reset edge no read, hist_done or result beat. The table credit's
// per-lane bounds are checked at the token buffer (amp_tokbuf_htb_chk), where all three
// parties of a lane's port are present. Covers: dynamic, fixed and stored results, tbl and hdr
// backpressure, all lanes requesting, a lane with two requests in the builder.
module amp_htb_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1,
  localparam int unsigned NRD        = (HTB_SYMS + HIST_RD_N - 1) / HIST_RD_N,
  localparam int unsigned ORDQ       = 8
) (
  input logic      clk_i,
  input logic      rst_ni,
        amp_htb_if lane  [NUM_CLANES]
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  logic [NUM_CLANES-1:0] req_valid;
  logic [NUM_CLANES-1:0] req_ready;
  logic [NUM_CLANES-1:0] req_fire;
  logic [NUM_CLANES-1:0] rd_en;
  logic [NUM_CLANES-1:0] res_valid;
  logic [NUM_CLANES-1:0] res_fire;
  logic [NUM_CLANES-1:0] res_end;  // the result's last beat is taken
  logic [NUM_CLANES-1:0] any_out;  // a read, hist_done or result valid of the lane is high

  // ---------------------------------------------------------------------------------------------
  // Per lane
  // ---------------------------------------------------------------------------------------------
  for (genvar g = 0; g < NUM_CLANES; g++) begin : g_lane
    typedef enum logic [1:0] {
      R_IDLE,  // waiting for a res beat
      R_TBL,   // res BT_DYNAMIC taken: tbl beats
      R_HDR    // last tbl beat taken: hdr beats
    } res_st_e;

    res_st_e st_q;
    logic [HTB_IDX_W-1:0] tbl_cnt_q;
    logic hist_open_q;  // a request is taken and its hist_done has not come
    logic [HTB_IDX_W:0] rd_next_q;  // next histogram index the builder must read
    logic rd_last_q;  // a histogram read was issued in the previous cycle
    logic tbl_fire;
    logic hdr_fire;
    logic [HTB_IDX_W:0] rd_last_idx;
    logic [2*MAX_CODE_LEN-1:0] code_wide;
    logic [2*HTB_HDR_W-1:0] hdr_wide;

    assign req_valid[g] = lane[g].req_valid;
    assign req_ready[g] = lane[g].req_ready;
    assign req_fire[g] = lane[g].req_valid && lane[g].req_ready;
    assign rd_en[g] = lane[g].hist_rd_en;
    assign res_valid[g] = lane[g].res_valid;
    assign res_fire[g] = lane[g].res_valid && lane[g].res_ready;
    assign tbl_fire = lane[g].tbl_valid && lane[g].tbl_ready;
    assign hdr_fire = lane[g].hdr_valid && lane[g].hdr_ready;
    assign res_end[g] = (res_fire[g] && lane[g].res_btype != BT_DYNAMIC) ||
        (hdr_fire && lane[g].hdr_last);
    assign any_out[g] = lane[g].hist_rd_en || lane[g].hist_done || lane[g].res_valid ||
        lane[g].tbl_valid || lane[g].hdr_valid;
    assign rd_last_idx = (HTB_IDX_W + 1)'((NRD - 1) * HIST_RD_N);
    assign code_wide = {{MAX_CODE_LEN{1'b0}}, lane[g].tbl_code};
    assign hdr_wide = {{HTB_HDR_W{1'b0}}, lane[g].hdr_bits};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        st_q <= R_IDLE;
        tbl_cnt_q <= '0;
        hist_open_q <= 1'b0;
        rd_next_q <= '0;
        rd_last_q <= 1'b0;
      end else begin
        rd_last_q <= lane[g].hist_rd_en;
        if (req_fire[g]) begin
          hist_open_q <= 1'b1;
          rd_next_q   <= '0;
        end
        if (lane[g].hist_done) hist_open_q <= 1'b0;
        if (lane[g].hist_rd_en) rd_next_q <= rd_next_q + (HTB_IDX_W + 1)'(HIST_RD_N);
        unique case (st_q)
          R_IDLE: begin
            if (res_fire[g] && lane[g].res_btype == BT_DYNAMIC) begin
              st_q <= R_TBL;
              tbl_cnt_q <= '0;
            end
          end
          R_TBL: begin
            if (tbl_fire) begin
              tbl_cnt_q <= tbl_cnt_q + 1'b1;
              if (32'(tbl_cnt_q) == HTB_SYMS - 1) st_q <= R_HDR;
            end
          end
          R_HDR: begin
            if (hdr_fire && lane[g].hdr_last) st_q <= R_IDLE;
          end
          default: st_q <= R_IDLE;
        endcase
      end
    end

    // Handshakes
    a_res_stable :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].res_valid && !lane[g].res_ready |=> lane[g].res_valid && $stable(
        lane[g].res_btype
    ));
    a_tbl_stable :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].tbl_valid && !lane[g].tbl_ready |=> lane[g].tbl_valid && $stable(
        lane[g].tbl_sym
    ) && $stable(
        lane[g].tbl_code
    ) && $stable(
        lane[g].tbl_len
    ));
    a_hdr_stable :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hdr_valid && !lane[g].hdr_ready |=> lane[g].hdr_valid && $stable(
        lane[g].hdr_bits
    ) && $stable(
        lane[g].hdr_nbits
    ) && $stable(
        lane[g].hdr_last
    ));

    // Result order on the lane: res, then HTB_SYMS tbl beats, then hdr up to hdr_last
    a_res_when_idle :
    assert property (@(posedge clk_i) disable iff (chk_off) lane[g].res_valid |-> st_q == R_IDLE);
    a_tbl_after_res :
    assert property (@(posedge clk_i) disable iff (chk_off) lane[g].tbl_valid |-> st_q == R_TBL);
    a_hdr_after_tbl :
    assert property (@(posedge clk_i) disable iff (chk_off) lane[g].hdr_valid |-> st_q == R_HDR);
    a_tbl_sym_order :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].tbl_valid |-> lane[g].tbl_sym == tbl_cnt_q);

    // Payload format
    a_res_btype :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].res_valid |-> lane[g].res_btype inside {BT_STORED, BT_FIXED, BT_DYNAMIC});
    a_tbl_code_width :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].tbl_valid |-> (code_wide >> lane[g].tbl_len) == '0);
    a_hdr_nbits :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hdr_valid |-> lane[g].hdr_nbits != '0 && 32'(lane[g].hdr_nbits) <= HTB_HDR_W);
    a_hdr_full :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hdr_valid && !lane[g].hdr_last |-> 32'(lane[g].hdr_nbits) == HTB_HDR_W);
    a_hdr_zero_above :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hdr_valid |-> (hdr_wide >> lane[g].hdr_nbits) == '0);

    // Histogram reads: between a taken request and its hist_done, in ascending order
    a_rd_open :
    assert property (@(posedge clk_i) disable iff (chk_off) lane[g].hist_rd_en |-> hist_open_q);
    a_rd_order :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hist_rd_en |-> {1'b0, lane[g].hist_rd_idx} == rd_next_q &&
        rd_next_q <= rd_last_idx);
    a_done_open :
    assert property (@(posedge clk_i) disable iff (chk_off) lane[g].hist_done |-> hist_open_q);
    a_done_after_reads :
    assert property (@(posedge clk_i) disable iff (chk_off)
      lane[g].hist_done |-> rd_next_q == rd_last_idx + (HTB_IDX_W + 1)'(HIST_RD_N) &&
        !rd_last_q && !lane[g].hist_rd_en);
    // A new request is taken only after the previous one's histogram is done with.
    a_req_after_done :
    assert property (@(posedge clk_i) disable iff (chk_off)
      req_fire[g] |-> !hist_open_q || lane[g].hist_done);

    // Round robin: while the lane holds req_valid, other lanes' requests taken before it
    int unsigned passed_q;
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !lane[g].req_valid || req_fire[g]) begin
        passed_q <= 0;
      end else if ((req_fire & ~(NUM_CLANES'(1) << g)) != '0) begin
        passed_q <= passed_q + 1;
      end
    end
    a_rr_fair :
    assert property (@(posedge clk_i) disable iff (chk_off) passed_q <= NUM_CLANES - 1);

    // Requests of the lane taken whose res beat has not been taken (the unit bench's lane
    // models may hold more than the table credit allows, so this is only covered here).
    int unsigned pend_q;
    always_ff @(posedge clk_i) begin
      if (!rst_ni) pend_q <= 0;
      else pend_q <= pend_q + 32'(req_fire[g]) - 32'(res_fire[g] && pend_q != 0);
    end
    c_two_pending :
    cover property (@(posedge clk_i) disable iff (chk_off) pend_q == 2);

    c_dynamic :
    cover property (@(posedge clk_i) disable iff (chk_off) hdr_fire && lane[g].hdr_last);
    c_stored :
    cover property (@(posedge clk_i) disable iff (chk_off)
      res_fire[g] && lane[g].res_btype == BT_STORED);
    c_fixed :
    cover property (@(posedge clk_i) disable iff (chk_off)
      res_fire[g] && lane[g].res_btype == BT_FIXED);
    c_tbl_stall :
    cover property (@(posedge clk_i) disable iff (chk_off) lane[g].tbl_valid && !lane[g].tbl_ready);
    c_hdr_stall :
    cover property (@(posedge clk_i) disable iff (chk_off) lane[g].hdr_valid && !lane[g].hdr_ready);
  end : g_lane

  // ---------------------------------------------------------------------------------------------
  // Over the lanes
  // ---------------------------------------------------------------------------------------------
  a_req_ready_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(req_ready));
  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(rd_en));
  a_res_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(res_valid));

  // Results in the order the requests were taken: a queue of the lanes of taken requests whose
  // result has not ended; only its head's lane may present res, tbl or hdr.
  logic        [    LANE_W-1:0] ordq_q    [ORDQ];
  int unsigned                  ordq_wr_q;
  int unsigned                  ordq_rd_q;
  int unsigned                  ordq_n;
  logic        [    LANE_W-1:0] head;
  logic        [    LANE_W-1:0] req_lane;
  logic        [NUM_CLANES-1:0] res_any;

  assign ordq_n = ordq_wr_q - ordq_rd_q;
  assign head   = ordq_q[ordq_rd_q%ORDQ];

  always_comb begin
    req_lane = '0;
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      if (req_fire[l]) req_lane = LANE_W'(l);
    end
  end

  for (genvar g = 0; g < NUM_CLANES; g++) begin : g_any
    assign res_any[g] = lane[g].res_valid || lane[g].tbl_valid || lane[g].hdr_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ordq_wr_q <= 0;
      ordq_rd_q <= 0;
    end else begin
      if (req_fire != '0) begin
        ordq_q[ordq_wr_q%ORDQ] <= req_lane;
        ordq_wr_q <= ordq_wr_q + 1;
      end
      if (res_end != '0) ordq_rd_q <= ordq_rd_q + 1;
    end
  end

  a_ordq_bound :
  assert property (@(posedge clk_i) disable iff (chk_off) ordq_n < ORDQ);
  a_result_of_request :
  assert property (@(posedge clk_i) disable iff (chk_off) res_any != '0 |-> ordq_n != 0);
  a_result_order :
  assert property (@(posedge clk_i) disable iff (chk_off)
    res_any != '0 |-> res_any == (NUM_CLANES'(1) << head));

  c_all_request :
  cover property (@(posedge clk_i) disable iff (chk_off) req_valid == '1);

  // Reset: in the cycle after a reset edge the builder reads nothing and presents no result
  // (req_ready may be high: it only takes a request together with req_valid).
  a_reset_idle :
  assert property (@(posedge clk_i) disable iff ($realtime == 0.0) !rst_ni |=> any_out == '0);
endmodule : amp_htb_chk
