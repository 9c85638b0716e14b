// amp_htb_hdr: header bits of a dynamic block after BTYPE, packed into hdr beats of 32 bits
// (the last beat holds the rest). Owns the header RAM (two run-length items per word, written
// by amp_htb_rle). After start_i it pushes HLIT - 257, HDIST - 1, HCLEN - 4 (14 bits), the
// HCLEN code-length code lengths in the permuted order (at most 30 bits per push), then one
// pair of items per push: each item's code from its most significant bit (bit-reversed into
// stream order) and its extra bits. Item pairs come from a two-stage read pipeline (RAM data,
// then the rendered pair). The accumulator holds 96 bits: a push of up to 32 bits is taken
// while it holds fewer than 64, and a beat leaves while it holds more than 32 (or the rest
// after the last push), so pushes and beats each run at one per cycle. Beat payloads are
// stable while hdr_valid_o is high. done_o pulses with the last beat's handshake.
module amp_htb_hdr
  import amp_pkg::*;
#(
  localparam int unsigned ITEM_W = 12,
  localparam int unsigned HR_AW = 8,
  localparam int unsigned HR_DEPTH = 160,
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned ACC_W = 96,
  localparam int unsigned NACC_W = 7
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  // Header RAM write port (run-length coder)
  input  logic                                           hr_we_i,
  input  logic [              HR_AW-1:0]                 hr_addr_i,
  input  logic [           2*ITEM_W-1:0]                 hr_wdata_i,
  // Start; the context inputs hold until done_o
  input  logic                                           start_i,
  input  logic [          HTB_IDX_W-1:0]                 hlit_i,
  input  logic [                    5:0]                 hdist_i,
  input  logic [                    4:0]                 hclen_i,
  input  logic [            CL_SYMS-1:0][           2:0] len_cl_i,
  input  logic [            CL_SYMS-1:0][MAX_CL_LEN-1:0] code_cl_i,
  input  logic [              CNT_W-1:0]                 n_items_i,
  output logic                                           done_o,
  // Header beats
  output logic                                           hdr_valid_o,
  input  logic                                           hdr_ready_i,
  output logic [          HTB_HDR_W-1:0]                 hdr_bits_o,
  output logic [$clog2(HTB_HDR_W+1)-1:0]                 hdr_nbits_o,
  output logic                                           hdr_last_o
);
  localparam logic [CL_SYMS-1:0][4:0] CL_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };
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
  logic      [         31:0] push_val;
  logic      [          5:0] push_n;
  logic                      pop;
  logic      [     NB_W-1:0] pop_n;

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
  assign n_cl1 = (hclen_i > 5'd10) ? (hclen_i - 5'd10) : 5'd0;

  // ---------------------------------------------------------------------------------------------
  // Item pipeline: D (RAM data), R (rendered pair)
  // ---------------------------------------------------------------------------------------------
  logic [   CNT_W-1:0] n_words;
  logic [   CNT_W-1:0] rw_q;  // words read
  logic                rd_issue;
  logic                dv_q;
  logic                d_two_q;  // the word in D holds two items
  logic [2*ITEM_W-1:0] hr_rdata;
  logic                rv_q;
  logic [        31:0] rbits_q;
  logic [         5:0] rn_q;
  logic                d_to_r;
  logic                r_push;

  assign n_words  = (n_items_i + CNT_W'(1)) >> 1;
  assign r_push   = (state_q == HP_ITEMS) && rv_q && push_ok;
  assign d_to_r   = dv_q && (!rv_q || r_push);
  assign rd_issue = (state_q == HP_ITEMS) && (rw_q < n_words) && (!dv_q || d_to_r);

  amp_ram_1r1w #(
    .DEPTH(HR_DEPTH),
    .WIDTH(2 * ITEM_W)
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
      dv_q <= 1'b0;
      rv_q <= 1'b0;
    end else if (start_i) begin
      dv_q <= 1'b0;
      rv_q <= 1'b0;
    end else begin
      if (rd_issue) begin
        dv_q <= 1'b1;
      end else if (d_to_r) begin
        dv_q <= 1'b0;
      end
      if (d_to_r) begin
        rv_q <= 1'b1;
      end else if (r_push) begin
        rv_q <= 1'b0;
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
      d_two_q <= ((rw_q << 1) + CNT_W'(1)) < n_items_i;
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

  logic [13:0] b0;
  logic [13:0] b1;
  logic [ 3:0] n0;
  logic [ 3:0] n1;

  assign b0 = item_bits(hr_rdata[ITEM_W-1:0], len_cl_i, code_cl_i);
  assign b1 = item_bits(hr_rdata[2*ITEM_W-1:ITEM_W], len_cl_i, code_cl_i);
  assign n0 = item_n(hr_rdata[ITEM_W-1-:5], len_cl_i);
  assign n1 = d_two_q ? item_n(hr_rdata[2*ITEM_W-1-:5], len_cl_i) : 4'd0;

  always_ff @(posedge clk_i) begin
    if (d_to_r) begin
      rbits_q <= 32'(b0) | (d_two_q ? (32'(b1) << n0) : 32'd0);
      rn_q    <= 6'(n0) + 6'(n1);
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
        push_val = 32'({4'(hclen_i - 5'd4), 5'(hdist_i - 6'd1), 5'(hlit_i - HTB_IDX_W'(257))});
        push_n   = 6'd14;
        push     = push_ok;
      end
      HP_CL0: begin
        push_val = 32'(cl_vec[29:0]) & ((32'd1 << (3 * n_cl0)) - 32'd1);
        push_n   = 6'(3 * n_cl0);
        push     = push_ok;
      end
      HP_CL1: begin
        push_val = 32'(cl_vec[3*CL_SYMS-1:30]) & ((32'd1 << (3 * n_cl1)) - 32'd1);
        push_n   = 6'(3 * n_cl1);
        push     = push_ok;
      end
      HP_ITEMS: begin
        push_val = rbits_q;
        push_n   = rn_q;
        push     = r_push;
      end
      default: ;
    endcase
  end

  logic flush;
  assign flush = (state_q == HP_FLUSH);
  assign hdr_valid_o = (nacc_q > NACC_W'(32)) || (flush && (nacc_q != '0));
  assign hdr_bits_o = acc_q[HTB_HDR_W-1:0];
  assign pop_n = (nacc_q >= NACC_W'(32)) ? NB_W'(32) : NB_W'(nacc_q);
  assign hdr_nbits_o = pop_n;
  assign hdr_last_o = flush && (nacc_q <= NACC_W'(32));
  assign pop = hdr_valid_o && hdr_ready_i;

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
          if ((rw_q == n_words) && !dv_q && !rv_q) begin
            state_q <= HP_FLUSH;
          end
        end
        HP_FLUSH: begin
          if (pop && hdr_last_o) begin
            state_q <= HP_IDLE;
          end
        end
        default: state_q <= HP_IDLE;
      endcase
    end
  end

  assign done_o = flush && pop && hdr_last_o;
endmodule : amp_htb_hdr
