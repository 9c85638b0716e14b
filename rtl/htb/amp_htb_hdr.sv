// amp_htb_hdr: header bits of a dynamic block after BTYPE, packed into hdr beats of 32 bits
// (the last beat holds the rest). Owns the header RAM (four run-length items per word, written
// by amp_htb_rle). start_i may come while the coder still writes: after it, it pushes
// HLIT - 257, HDIST - 1, HCLEN - 4 (14 bits), the HCLEN code-length code lengths in the permuted
// order (at most 30 bits per push), then one word of items per push, a word only once the coder
// has written it (hr_words_i) and the last one after hr_fin_i: each item's code from its most
// significant bit (bit-reversed into stream order) and its extra bits. Words come through a
// three-stage pipeline (RAM data, the rendered items, the items joined into one value of up to
// 56 bits). The accumulator holds 128 bits: a push is taken while it holds fewer than 64, and a
// beat leaves while it holds more than 32 (or the rest after the last push) into a beat FIFO of
// BQ_DEPTH entries, so pushes and beats each run at one per cycle. The FIFO's beats go out on
// hdr_* only while send_i (the table's beats are all sent), so the header is packed while the
// table is sent. Beat payloads are stable while hdr_valid_o is high. done_o pulses with the last
// beat's handshake.
module amp_htb_hdr
  import amp_pkg::*;
#(
  localparam int unsigned ITEM_W = 12,
  localparam int unsigned HR_AW = 7,
  localparam int unsigned NPW = 4,  // items per header RAM word
  localparam int unsigned HR_DEPTH = 80,
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned ACC_W = 128,
  localparam int unsigned NACC_W = 8,
  localparam int unsigned BQ_DEPTH = 32  // beats held before send_i: a full-alphabet header
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  // Header RAM write port (run-length coder)
  input  logic                                           hr_we_i,
  input  logic [              HR_AW-1:0]                 hr_addr_i,
  input  logic [         NPW*ITEM_W-1:0]                 hr_wdata_i,
  // Start; the context inputs hold until done_o
  input  logic                                           start_i,
  input  logic [          HTB_IDX_W-1:0]                 hlit_i,
  input  logic [                    5:0]                 hdist_i,
  input  logic [                    4:0]                 hclen_i,
  input  logic [            CL_SYMS-1:0][           2:0] len_cl_i,
  input  logic [            CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl_i,
  input  logic [              CNT_W-1:0]                 n_items_i,    // items, final at hr_fin_i
  input  logic [              HR_AW-1:0]                 hr_words_i,   // words written so far
  input  logic                                           hr_fin_i,     // every word written
  input  logic                                           send_i,       // beats may leave
  output logic                                           done_o,
  // Header beats
  output logic                                           hdr_valid_o,
  input  logic                                           hdr_ready_i,
  output logic [          HTB_HDR_W-1:0]                 hdr_bits_o,
  output logic [$clog2(HTB_HDR_W+1)-1:0]                 hdr_nbits_o,
  output logic                                           hdr_last_o
);
  localparam int unsigned NB_W = $clog2(HTB_HDR_W + 1);

  typedef enum logic [2:0] {
    HP_IDLE,
    HP_FIELDS,  // HLIT, HDIST, HCLEN
    HP_CL0,     // code-length code lengths 0 .. 9 of the order
    HP_CL1,     // lengths 10 .. HCLEN-1
    HP_ITEMS,   // run-length items
    HP_FLUSH    // the rest of the accumulator
  } hp_state_e;

  hp_state_e                 state_q;
  logic      [    ACC_W-1:0] acc_q;
  logic      [   NACC_W-1:0] nacc_q;
  logic                      push_ok;
  logic                      push;
  logic      [         55:0] push_val;
  logic      [          5:0] push_n;
  logic                      pop;
  logic      [     NB_W-1:0] pop_n;
  logic                      pk_valid;  // a beat of the accumulator
  logic                      pk_ready;  // the beat FIFO has room
  logic                      pk_last;

  // ---------------------------------------------------------------------------------------------
  // Fixed fields and code-length code lengths
  // ---------------------------------------------------------------------------------------------
  logic      [3*CL_SYMS-1:0] cl_vec;
  logic      [          4:0] n_cl0;  // lengths in the first push
  logic      [          4:0] n_cl1;

  always_comb begin
    for (int unsigned k = 0; k < CL_SYMS; k++) begin
      cl_vec[3*k+:3] = len_cl_i[CL_ORDER[k]];
    end
  end

  assign n_cl0 = (hclen_i > 5'd10) ? 5'd10 : hclen_i;
  // Lengths past HCLEN are masked off
  logic [29:0] cl_lo;
  logic [26:0] cl_hi;
  logic [29:0] cl_lo_mask;
  logic [26:0] cl_hi_mask;
  assign cl_lo_mask = (30'd1 << (5'd3 * n_cl0)) - 30'd1;
  assign cl_hi_mask = (27'd1 << (5'd3 * n_cl1)) - 27'd1;
  assign cl_lo = cl_vec[29:0] & cl_lo_mask;
  assign cl_hi = cl_vec[3*CL_SYMS-1:30] & cl_hi_mask;
  assign n_cl1 = (hclen_i > 5'd10) ? (hclen_i - 5'd10) : 5'd0;

  // ---------------------------------------------------------------------------------------------
  // Item pipeline: D (RAM data), R1 (rendered items), R2 (joined items)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NI_W = $clog2(NPW + 1);

  logic [     CNT_W-1:0]       rw_q;  // words read
  logic                        rd_issue;
  logic                        dv_q;
  logic [      NI_W-1:0]       d_n_q;  // items in the word in D
  logic [NPW*ITEM_W-1:0]       hr_rdata;
  logic                        r1v_q;
  logic [       NPW-1:0][13:0] r1bits_q;
  logic [       NPW-1:0][ 3:0] r1n_q;
  logic                        r2v_q;
  logic [          55:0]       r2bits_q;
  logic [           5:0]       r2n_q;
  logic                        d_to_r1;
  logic                        r1_to_r2;
  logic                        r2_push;
  logic [     CNT_W-1:0]       items_left;

  assign r2_push = (state_q == HP_ITEMS) && r2v_q && push_ok;
  assign r1_to_r2 = r1v_q && (!r2v_q || r2_push);
  assign d_to_r1 = dv_q && (!r1v_q || r1_to_r2);
  // Only words the coder has written are read (a word written in a cycle is readable from the
  // next, when hr_words_i counts it). The coder writes a partial word only as its last one,
  // with hr_fin_i from the next cycle, so every word read before hr_fin_i holds NPW items.
  assign rd_issue = (state_q == HP_ITEMS) && (rw_q < CNT_W'(hr_words_i)) && (!dv_q || d_to_r1);
  assign items_left = n_items_i - (rw_q << $clog2(NPW));

  amp_ram_1r1w #(
    .DEPTH(HR_DEPTH),
    .WIDTH(NPW * ITEM_W)
  ) u_hram (
    .clk_i     (clk_i),
    .we_i      (hr_we_i),
    .waddr_i   (hr_addr_i),
    .wdata_i   (hr_wdata_i),
    .re_i      (rd_issue),
    .raddr_i   (HR_AW'(rw_q)),
    .rdata_o   (hr_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dv_q  <= 1'b0;
      r1v_q <= 1'b0;
      r2v_q <= 1'b0;
    end else if (start_i) begin
      dv_q  <= 1'b0;
      r1v_q <= 1'b0;
      r2v_q <= 1'b0;
    end else begin
      if (rd_issue) begin
        dv_q <= 1'b1;
      end else if (d_to_r1) begin
        dv_q <= 1'b0;
      end
      if (d_to_r1) begin
        r1v_q <= 1'b1;
      end else if (r1_to_r2) begin
        r1v_q <= 1'b0;
      end
      if (r1_to_r2) begin
        r2v_q <= 1'b1;
      end else if (r2_push) begin
        r2v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rw_q <= '0;
    end else if (rd_issue) begin
      rw_q <= rw_q + CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      d_n_q <= (!hr_fin_i || (items_left >= CNT_W'(NPW))) ? NI_W'(NPW) : NI_W'(items_left);
    end
  end

  // Stream bits of one item: the code reversed (its MSB first on the stream), then the extra bits
  function automatic logic [13:0] item_bits(input logic [ITEM_W-1:0] it,
                                            input logic [CL_SYMS-1:0][2:0] lens,
                                            input logic [CL_SYMS-1:0][MAX_CL_LEN-1:0] codes);
    logic [4:0] sym;
    logic [6:0] ext;
    logic [2:0] l;
    logic [MAX_CL_LEN-1:0] c;
    logic [MAX_CL_LEN-1:0] rev;
    sym = it[ITEM_W-1-:5];
    ext = it[6:0];
    l   = lens[sym];
    c   = codes[sym];
    for (int unsigned b = 0; b < MAX_CL_LEN; b++) begin
      rev[b] = c[MAX_CL_LEN-1-b];
    end
    rev = rev >> (3'(MAX_CL_LEN) - l);
    item_bits = 14'(rev) | (14'(ext) << l);
  endfunction

  function automatic logic [3:0] item_n(input logic [4:0] sym, input logic [CL_SYMS-1:0][2:0] lens);
    logic [3:0] xb;
    unique case (sym)
      5'd16:   xb = 4'd2;
      5'd17:   xb = 4'd3;
      5'd18:   xb = 4'd7;
      default: xb = 4'd0;
    endcase
    item_n = 4'(lens[sym]) + xb;
  endfunction

  // R1: each item's bits; items past the count of the word give no bits
  always_ff @(posedge clk_i) begin
    if (d_to_r1) begin
      for (int unsigned k = 0; k < NPW; k++) begin
        if (k < 32'(d_n_q)) begin
          r1bits_q[k] <= item_bits(hr_rdata[ITEM_W*k+:ITEM_W], len_cl_i, code_cl_i);
          r1n_q[k]    <= item_n(hr_rdata[ITEM_W*k+ITEM_W-1-:5], len_cl_i);
        end else begin
          r1bits_q[k] <= '0;
          r1n_q[k]    <= '0;
        end
      end
    end
  end

  // R2: the items joined in stream order
  logic [55:0] join_bits;
  logic [ 5:0] join_n;

  always_comb begin
    join_bits = '0;
    join_n    = '0;
    for (int unsigned k = 0; k < NPW; k++) begin
      join_bits = join_bits | (56'(r1bits_q[k]) << join_n);
      join_n    = join_n + 6'(r1n_q[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_to_r2) begin
      r2bits_q <= join_bits;
      r2n_q    <= join_n;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pushes into the accumulator, beats out of it
  // ---------------------------------------------------------------------------------------------
  assign push_ok = (nacc_q < NACC_W'(64));

  always_comb begin
    push_val = '0;
    push_n   = '0;
    push     = 1'b0;
    unique case (state_q)
      HP_FIELDS: begin
        push_val = 56'({4'(hclen_i - 5'd4), 5'(hdist_i - 6'd1), 5'(hlit_i - HTB_IDX_W'(257))});
        push_n   = 6'd14;
        push     = push_ok;
      end
      HP_CL0: begin
        push_val = 56'(cl_lo);
        push_n   = 6'(3 * n_cl0);
        push     = push_ok;
      end
      HP_CL1: begin
        push_val = 56'(cl_hi);
        push_n   = 6'(3 * n_cl1);
        push     = push_ok;
      end
      HP_ITEMS: begin
        push_val = r2bits_q;
        push_n   = r2n_q;
        push     = r2_push;
      end
      default: ;
    endcase
  end

  logic flush;
  assign flush = (state_q == HP_FLUSH);
  assign pk_valid = (nacc_q > NACC_W'(32)) || (flush && (nacc_q != '0));
  assign pop_n = (nacc_q >= NACC_W'(32)) ? NB_W'(32) : NB_W'(nacc_q);
  assign pk_last = flush && (nacc_q <= NACC_W'(32));
  assign pop = pk_valid && pk_ready;

  logic [ACC_W-1:0] acc_or;
  assign acc_or = push ? (acc_q | (ACC_W'(push_val) << nacc_q)) : acc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nacc_q <= '0;
    end else if (start_i) begin
      nacc_q <= '0;
    end else begin
      nacc_q <= nacc_q + (push ? NACC_W'(push_n) : '0) - (pop ? NACC_W'(pop_n) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (push || pop) begin
      acc_q <= pop ? (acc_or >> HTB_HDR_W) : acc_or;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= HP_IDLE;
    end else begin
      unique case (state_q)
        HP_IDLE: begin
          if (start_i) begin
            state_q <= HP_FIELDS;
          end
        end
        HP_FIELDS: begin
          if (push) begin
            state_q <= HP_CL0;
          end
        end
        HP_CL0: begin
          if (push) begin
            state_q <= (n_cl1 != '0) ? HP_CL1 : HP_ITEMS;
          end
        end
        HP_CL1: begin
          if (push) begin
            state_q <= HP_ITEMS;
          end
        end
        HP_ITEMS: begin
          if (hr_fin_i && (rw_q == CNT_W'(hr_words_i)) && !dv_q && !r1v_q && !r2v_q) begin
            state_q <= HP_FLUSH;
          end
        end
        HP_FLUSH: begin
          if (pop && pk_last) begin
            state_q <= HP_IDLE;
          end
        end
        default: state_q <= HP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beat FIFO: beats wait here until the table is sent; a full FIFO stalls the packer
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned BQ_W = HTB_HDR_W + NB_W + 1;

  logic                          bq_valid;
  logic                          bq_pop;
  logic [              BQ_W-1:0] bq_data;
  logic [$clog2(BQ_DEPTH+1)-1:0] bq_level;

  amp_fifo_sync #(
    .WIDTH(BQ_W),
    .DEPTH(BQ_DEPTH)
  ) u_bq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(pk_valid),
    .push_ready_o(pk_ready),
    .push_data_i ({pk_last, pop_n, acc_q[HTB_HDR_W-1:0]}),
    .pop_valid_o (bq_valid),
    .pop_ready_i (bq_pop),
    .pop_data_o  (bq_data),
    .level_o     (bq_level)
  );

  assign hdr_valid_o = bq_valid && send_i;
  assign bq_pop = hdr_valid_o && hdr_ready_i;
  assign hdr_bits_o = bq_data[HTB_HDR_W-1:0];
  assign hdr_nbits_o = bq_data[HTB_HDR_W+:NB_W];
  assign hdr_last_o = bq_data[BQ_W-1];
  assign done_o = bq_pop && hdr_last_o;

  logic unused_bq_level;
  assign unused_bq_level = ^bq_level;
endmodule : amp_htb_hdr
