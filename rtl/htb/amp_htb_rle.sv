// amp_htb_rle: run-length coder of the code-length sequence into code-length symbols 0 .. 18
// with their extra values, as the compression algorithm page's greedy loop emits them. Works on
// runs: a run of a non-zero value emits the value on its first entry and a 16 (6 repeats) at
// every sixth repeat; a run of zeros an 18 (138) at every 138th zero; at the end of a run the
// rest gives a 16 (3 .. 5 repeats), an 18 (11 .. 137 zeros), a 17 (3 .. 10 zeros) or up to two
// single lengths. An entry can emit up to three items; they leave up to two per cycle from a
// four-slot buffer, and in_ready_o is high while at most three items wait, so the coder takes
// one entry per cycle but after an entry of three items. Items are counted and
// written four per word to the header RAM (item 0 in the low bits); done_o pulses after the
// last word is written.
module amp_htb_rle
  import amp_pkg::*;
#(
  localparam int unsigned ITEM_W = 12,  // symbol (5 bits) and extra value (7 bits)
  localparam int unsigned NPW    = 4,   // items per header RAM word
  localparam int unsigned HR_AW  = 7,
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  start_i,
  // Code-length sequence
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  logic [           3:0] in_len_i,
  input  logic                  in_last_i,
  // Header RAM write port
  output logic                  hr_we_o,
  output logic [     HR_AW-1:0] hr_addr_o,
  output logic [NPW*ITEM_W-1:0] hr_wdata_o,
  // Result
  output logic                  done_o,
  output logic [     CNT_W-1:0] n_items_o,
  output logic [     HR_AW-1:0] words_o      // words written
);
  typedef struct packed {
    logic [4:0] sym;
    logic [6:0] ext;
  } item_t;

  localparam int unsigned CNT_RUN_W = 8;  // run count, up to 138

  logic                  run_v_q;  // a run is open
  logic  [          3:0] val_q;
  logic  [CNT_RUN_W-1:0] cnt_q;  // zeros of a zero run; repeats after the first otherwise
  item_t                 slot_q                                                           [4];
  logic  [          2:0] ecnt_q;  // items in the buffer
  logic                  accept;
  logic  [          1:0] n_emit;  // items leaving this cycle (0 .. 2)
  logic  [          2:0] n_left;  // items staying in the buffer
  item_t                 slot_d                                                           [4];

  // New items and run state for an accepted entry
  item_t                 lst                                                              [3];
  logic  [          1:0] lcnt;
  logic                  run_v_d;
  logic  [          3:0] val_d;
  logic  [CNT_RUN_W-1:0] cnt_d;

  function automatic item_t mk(input logic [4:0] sym, input logic [6:0] ext);
    mk = '{sym: sym, ext: ext};
  endfunction

  assign in_ready_o = (ecnt_q <= 3'd3);
  assign accept = in_valid_i && in_ready_o;
  assign n_emit = (ecnt_q >= 3'd2) ? 2'd2 : 2'(ecnt_q);
  assign n_left = ecnt_q - 3'(n_emit);

  always_comb begin
    item_t                 fl   [2];
    logic  [          1:0] fcnt;
    logic  [          3:0] v;
    logic  [CNT_RUN_W-1:0] c;
    logic                  open;
    lst  = '{default: '0};
    lcnt = '0;
    fl   = '{default: '0};
    fcnt = '0;
    v    = val_q;
    c    = cnt_q;
    open = run_v_q;
    // Continue, or close the open run and open a new one
    if (open && (in_len_i == v)) begin
      if ((v != 4'd0) && (c + 1'b1 == CNT_RUN_W'(6))) begin
        lst[0] = mk(5'd16, 7'd3);
        lcnt   = 2'd1;
        c      = '0;
      end else if ((v == 4'd0) && (c + 1'b1 == CNT_RUN_W'(138))) begin
        lst[0] = mk(5'd18, 7'd127);
        lcnt   = 2'd1;
        c      = '0;
      end else begin
        c = c + 1'b1;
      end
    end else begin
      if (open) begin
        // Close the old run
        if (v != 4'd0) begin
          if (c >= CNT_RUN_W'(3)) begin
            lst[0] = mk(5'd16, 7'(c - CNT_RUN_W'(3)));
            lcnt   = 2'd1;
          end else begin
            lst[0] = mk({1'b0, v}, 7'd0);
            lst[1] = mk({1'b0, v}, 7'd0);
            lcnt   = 2'(c);
          end
        end else begin
          if (c >= CNT_RUN_W'(11)) begin
            lst[0] = mk(5'd18, 7'(c - CNT_RUN_W'(11)));
            lcnt   = 2'd1;
          end else if (c >= CNT_RUN_W'(3)) begin
            lst[0] = mk(5'd17, 7'(c - CNT_RUN_W'(3)));
            lcnt   = 2'd1;
          end else begin
            lcnt = 2'(c);
          end
        end
      end
      // Open the new run
      v    = in_len_i;
      open = 1'b1;
      if (in_len_i != 4'd0) begin
        lst[lcnt] = mk({1'b0, in_len_i}, 7'd0);
        lcnt      = lcnt + 2'd1;
        c         = '0;
      end else begin
        c = CNT_RUN_W'(1);
      end
    end
    // The last entry closes its run
    if (in_last_i) begin
      if (v != 4'd0) begin
        if (c >= CNT_RUN_W'(3)) begin
          fl[0] = mk(5'd16, 7'(c - CNT_RUN_W'(3)));
          fcnt  = 2'd1;
        end else begin
          fl[0] = mk({1'b0, v}, 7'd0);
          fl[1] = mk({1'b0, v}, 7'd0);
          fcnt  = 2'(c);
        end
      end else begin
        if (c >= CNT_RUN_W'(11)) begin
          fl[0] = mk(5'd18, 7'(c - CNT_RUN_W'(11)));
          fcnt  = 2'd1;
        end else if (c >= CNT_RUN_W'(3)) begin
          fl[0] = mk(5'd17, 7'(c - CNT_RUN_W'(3)));
          fcnt  = 2'd1;
        end else begin
          fl[0] = mk(5'd0, 7'd0);
          fl[1] = mk(5'd0, 7'd0);
          fcnt  = 2'(c);
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (2'(k) < fcnt) begin
          lst[32'(lcnt)+k] = fl[k];
        end
      end
      lcnt = lcnt + fcnt;
      open = 1'b0;
    end
    run_v_d = open;
    val_d   = v;
    cnt_d   = c;
  end

  // Buffer: the items that stay move to the front, an accepted entry's items follow them.
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      slot_d[k] = slot_q[k];
      if (k + 32'(n_emit) < 4) begin
        slot_d[k] = slot_q[k+32'(n_emit)];
      end
      if (accept && (k >= 32'(n_left)) && (k < 32'(n_left) + 3)) begin
        slot_d[k] = lst[k-32'(n_left)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_v_q <= 1'b0;
      ecnt_q  <= '0;
    end else if (start_i) begin
      run_v_q <= 1'b0;
      ecnt_q  <= '0;
    end else begin
      ecnt_q <= n_left + (accept ? 3'(lcnt) : 3'd0);
      if (accept) begin
        run_v_q <= run_v_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      val_q <= val_d;
      cnt_q <= cnt_d;
    end
    if (accept || (n_emit != 2'd0)) begin
      slot_q <= slot_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counts and header RAM words: items collect in a 3-item register until a word is full
  // ---------------------------------------------------------------------------------------------
  logic              last_seen_q;  // the last entry was accepted
  logic  [      1:0] part_n_q;  // items collected, 0 .. 3
  item_t             part_q                                           [  3];
  item_t             word                                             [NPW];
  logic  [      2:0] tot;  // collected and emitted items of the cycle
  logic  [HR_AW-1:0] waddr_q;
  logic  [CNT_W-1:0] n_items_q;
  logic              fin;
  logic              fin_q;
  logic              wr_full;

  assign fin = last_seen_q && (ecnt_q == 3'd0) && !fin_q;
  assign tot = 3'(part_n_q) + 3'(n_emit);
  assign wr_full = (tot >= 3'(NPW));

  // The collected items, then the items emitted this cycle
  always_comb begin
    for (int unsigned k = 0; k < NPW; k++) begin
      if (k < 32'(part_n_q)) begin
        word[k] = part_q[k];
      end else if (k < 32'(tot)) begin
        word[k] = slot_q[k-32'(part_n_q)];
      end else begin
        word[k] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
      part_n_q    <= '0;
      fin_q       <= 1'b0;
    end else if (start_i) begin
      last_seen_q <= 1'b0;
      part_n_q    <= '0;
      fin_q       <= 1'b0;
    end else begin
      if (accept && in_last_i) begin
        last_seen_q <= 1'b1;
      end
      part_n_q <= wr_full ? 2'(tot - 3'(NPW)) : 2'(tot);
      if (fin) begin
        fin_q <= 1'b1;
      end
    end
  end

  // After a full word at most one emitted item stays: slot 1, after 3 collected items
  always_ff @(posedge clk_i) begin
    if (wr_full) begin
      part_q[0] <= slot_q[1];
    end else begin
      for (int unsigned k = 0; k < 3; k++) begin
        if ((k >= 32'(part_n_q)) && (k < 32'(tot))) begin
          part_q[k] <= slot_q[k-32'(part_n_q)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      waddr_q   <= '0;
      n_items_q <= '0;
    end else begin
      n_items_q <= n_items_q + CNT_W'(n_emit);
      if (wr_full || (fin && (part_n_q != '0))) begin
        waddr_q <= waddr_q + HR_AW'(1);
      end
    end
  end

  // A word is written when four items are there, or with the rest after the last item.
  assign hr_we_o   = wr_full || (fin && (part_n_q != '0));
  assign hr_addr_o = waddr_q;
  always_comb begin
    for (int unsigned k = 0; k < NPW; k++) begin
      hr_wdata_o[ITEM_W*k+:ITEM_W] = word[k];
    end
  end

  assign done_o = fin;
  assign n_items_o = n_items_q;
  assign words_o = waddr_q;
endmodule : amp_htb_rle
