// amp_htb_rle: run-length coder of the code-length sequence into code-length symbols 0 .. 18
// with their extra values, as the compression algorithm page's greedy loop emits them. Works on
// runs: a run of a non-zero value emits the value on its first entry and a 16 (6 repeats) at
// every sixth repeat; a run of zeros an 18 (138) at every 138th zero; at the end of a run the
// rest gives a 16 (3 .. 5 repeats), an 18 (11 .. 137 zeros), a 17 (3 .. 10 zeros) or up to two
// single lengths. An entry can emit up to three items; they leave one per cycle from a
// three-slot buffer, and in_ready_o is high while at most one item waits, so a run of distinct
// lengths moves at one entry per cycle. Items are counted into f_cl and written two per word
// to the header RAM (item 0 in the low half); done_o pulses after the last word is written.
module amp_htb_rle
  import amp_pkg::*;
#(
  localparam int unsigned ITEM_W = 12,  // symbol (5 bits) and extra value (7 bits)
  localparam int unsigned HR_AW = 8,
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           start_i,
  // Code-length sequence
  input  logic                           in_valid_i,
  output logic                           in_ready_o,
  input  logic [         3:0]            in_len_i,
  input  logic                           in_last_i,
  // Header RAM write port
  output logic                           hr_we_o,
  output logic [   HR_AW-1:0]            hr_addr_o,
  output logic [2*ITEM_W-1:0]            hr_wdata_o,
  // Result
  output logic                           done_o,
  output logic [   CNT_W-1:0]            n_items_o,
  output logic [ CL_SYMS-1:0][CNT_W-1:0] f_cl_o
);
  typedef struct packed {
    logic [4:0] sym;
    logic [6:0] ext;
  } item_t;

  localparam int unsigned CNT_RUN_W = 8;  // run count, up to 138

  logic                  run_v_q;  // a run is open
  logic  [          3:0] val_q;
  logic  [CNT_RUN_W-1:0] cnt_q;  // zeros of a zero run; repeats after the first otherwise
  item_t                 slot_q                                                           [3];
  logic  [          1:0] ecnt_q;  // items in the buffer
  logic                  accept;
  logic                  emit;
  item_t                 emit_item;

  // New items and run state for an accepted entry
  item_t                 lst                                                              [3];
  logic  [          1:0] lcnt;
  logic                  run_v_d;
  logic  [          3:0] val_d;
  logic  [CNT_RUN_W-1:0] cnt_d;

  function automatic item_t mk(input logic [4:0] sym, input logic [6:0] ext);
    mk = '{sym: sym, ext: ext};
  endfunction

  assign in_ready_o = (ecnt_q <= 2'd1);
  assign accept = in_valid_i && in_ready_o;
  assign emit = (ecnt_q != 2'd0);
  assign emit_item = slot_q[0];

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
          lst[(32'(lcnt)+k)%3] = fl[k];
        end
      end
      lcnt = lcnt + fcnt;
      open = 1'b0;
    end
    run_v_d = open;
    val_d   = v;
    cnt_d   = c;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_v_q <= 1'b0;
      ecnt_q  <= '0;
    end else if (start_i) begin
      run_v_q <= 1'b0;
      ecnt_q  <= '0;
    end else if (accept) begin
      run_v_q <= run_v_d;
      ecnt_q  <= lcnt;
    end else if (emit) begin
      ecnt_q <= ecnt_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      val_q  <= val_d;
      cnt_q  <= cnt_d;
      slot_q <= lst;
    end else if (emit) begin
      slot_q[0] <= slot_q[1];
      slot_q[1] <= slot_q[2];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counts and header RAM words
  // ---------------------------------------------------------------------------------------------
  logic                           last_seen_q;  // the last entry was accepted
  logic                           half_v_q;
  item_t                          half_q;
  logic  [  HR_AW-1:0]            waddr_q;
  logic  [  CNT_W-1:0]            n_items_q;
  logic  [CL_SYMS-1:0][CNT_W-1:0] f_cl_q;
  logic                           fin;
  logic                           fin_q;

  assign fin = last_seen_q && (ecnt_q == 2'd0) && !fin_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
      half_v_q    <= 1'b0;
      fin_q       <= 1'b0;
    end else if (start_i) begin
      last_seen_q <= 1'b0;
      half_v_q    <= 1'b0;
      fin_q       <= 1'b0;
    end else begin
      if (accept && in_last_i) begin
        last_seen_q <= 1'b1;
      end
      if (emit) begin
        half_v_q <= ~half_v_q;
      end
      if (fin) begin
        fin_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && !half_v_q) begin
      half_q <= emit_item;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      waddr_q   <= '0;
      n_items_q <= '0;
      f_cl_q    <= '0;
    end else if (emit) begin
      n_items_q             <= n_items_q + CNT_W'(1);
      f_cl_q[emit_item.sym] <= f_cl_q[emit_item.sym] + CNT_W'(1);
      if (half_v_q) begin
        waddr_q <= waddr_q + HR_AW'(1);
      end
    end
  end

  // A word is written with its second item, or with one item when the last item is odd.
  assign hr_we_o = (emit && half_v_q) || (fin && half_v_q);
  assign hr_addr_o = waddr_q;
  assign hr_wdata_o = fin ? {ITEM_W'(0), half_q} : {emit_item, half_q};

  assign done_o = fin;
  assign n_items_o = n_items_q;
  assign f_cl_o = f_cl_q;
endmodule : amp_htb_rle
