// amp_tokbuf_pp: ping-pong control of the token RAM (buffered path of the token buffer).
// The RAM has rows of N_TOK tokens (N_TOK x 24 bits), ROWS rows per half. Fill: a beat at block
// position wp is rotated by wp mod N_TOK into an assembly register that holds the open row;
// a row is written when it is complete, and the block's last partial row when the block closes
// (eob or last), through a two-entry write queue whose head drives the RAM write port from
// flops (at most one row is written per cycle; a beat completes at most one row, its close at
// most one more). The close marks the half full and filling moves to the other half. Drain:
// the oldest full half is read one row per cycle once none of its rows waits in the write
// queue; the data enter a three-entry queue whose head is the output; a read is issued only
// when the queue has room for it and for the read in flight. The fill never writes a full
// half, a queued write never goes to the half being read, and the fill waits while the half's
// histogram is held for the table builder (hist_held_i).
// Handshakes: f_valid_i/f_ready_o; dq_valid_o/dq_ready_i. RAM read latency one cycle.
// Latency: first beat of a block three cycles after its half is closed (write queue, read).
module amp_tokbuf_pp
  import amp_pkg::*;
#(
  parameter int unsigned N_TOK = SRV_CLANE_BYTES,
  parameter int unsigned DEPTH = SRV_TOKBUF_DEPTH,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1),
  localparam int unsigned ROWS = DEPTH / N_TOK,  // rows per half
  localparam int unsigned ROW_W = $clog2(ROWS),
  localparam int unsigned RAM_AW = ROW_W + 1  // half, row
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // Fill beats (from the look-ahead register of the cut stage)
  input  logic                f_valid_i,
  output logic                f_ready_o,
  input  token_t [ N_TOK-1:0] f_tok_i,
  input  logic   [ CNT_W-1:0] f_count_i,
  input  logic                f_eob_i,
  input  logic                f_last_i,
  // Half holds a histogram not yet released by the table builder
  input  logic   [       1:0] hist_held_i,
  // Fill state towards the histograms: a beat is written, it closes the half, the half
  output logic                f_fire_o,
  output logic                f_close_o,
  output logic                f_half_o,
  // RAM: write port (one row of N_TOK tokens), from the write queue head
  output logic                ram_we_o,
  output logic   [RAM_AW-1:0] ram_waddr_o,
  output token_t [ N_TOK-1:0] ram_wdata_o,
  // RAM: read port (one row)
  output logic                ram_re_o,
  output logic   [RAM_AW-1:0] ram_raddr_o,
  input  token_t [ N_TOK-1:0] ram_rdata_i,
  // Drained beats
  output logic                dq_valid_o,
  input  logic                dq_ready_i,
  output token_t [ N_TOK-1:0] dq_tok_o,
  output logic   [ CNT_W-1:0] dq_count_o,
  output logic                dq_eob_o,
  output logic                dq_last_o,
  // Nothing held: both halves empty, no write queued, no read in flight, drain queue empty
  output logic                idle_o
);
  localparam int unsigned LN = $clog2(N_TOK);
  localparam int unsigned WP_W = $clog2(DEPTH) + 1;  // token position in a half, 0 .. DEPTH
  localparam int unsigned DQ_DEPTH = 3;
  localparam int unsigned DQ_W = N_TOK * TOKEN_W + CNT_W + 2;
  localparam int unsigned DQ_LVL_W = $clog2(DQ_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 2;  // write queue entries
  localparam int unsigned WQ_LVL_W = 2;  // 0 .. 2

  // Ping-pong state
  logic   [         1:0] full_q;  // half holds a closed block not yet drained
  logic                  fill_half_q;
  logic                  drain_half_q;
  logic   [    WP_W-1:0] wp_q;  // tokens written into the fill half
  token_t [   N_TOK-1:0] asm_q;  // assembly register: the open row, slots < wp mod N
  // Half descriptors (written when the half is closed)
  logic   [   ROW_W-1:0] d_last_row_q                                                 [       2];
  logic   [   CNT_W-1:0] d_last_cnt_q                                                 [       2];
  logic                  d_eob_q                                                      [       2];
  logic                  d_last_q                                                     [       2];
  logic                  d_empty_q                                                    [       2];
  // Fill
  logic                  f_fire;
  logic                  f_close;
  logic   [    WP_W-1:0] f_end;  // block position after the beat
  logic   [    WP_W-2:0] f_end_m1;  // last token's position
  logic   [      LN-1:0] wp_lo;
  logic   [   ROW_W-1:0] wp_row;
  logic   [        LN:0] row_fill;  // tokens of the open row with the beat, 0 .. 2N-1
  logic                  row_done;  // the beat completes the open row
  logic                  part_row;  // the close leaves a partial row to write
  token_t [   N_TOK-1:0] rot;  // the beat rotated to its row positions
  token_t [   N_TOK-1:0] merged;  // the open row with the beat
  // Write queue (flops): entry 0 is the head, written to the RAM in the cycle it is valid
  logic   [WQ_DEPTH-1:0] wq_valid_q;
  logic   [  RAM_AW-1:0] wq_addr_q                                                    [WQ_DEPTH];
  token_t [   N_TOK-1:0] wq_data_q                                                    [WQ_DEPTH];
  logic   [WQ_LVL_W-1:0] wq_level;
  logic   [WQ_LVL_W-1:0] wq_kept;  // entries left after this cycle's write
  logic   [WQ_LVL_W-1:0] wq_push_n;  // rows the beat pushes, 0 .. 2
  logic   [         1:0] wq_pend;  // a queued row of the half waits for its write
  logic                  push_a;  // first pushed row: the completed or partial row
  logic                  push_b;  // second pushed row: the remainder after a row
  logic   [  RAM_AW-1:0] push_a_addr;
  logic   [  RAM_AW-1:0] push_b_addr;
  // Drain
  logic   [   ROW_W-1:0] dr_row_q;
  logic                  dr_issue;
  logic                  dr_last_row;
  logic   [   CNT_W-1:0] dr_count;
  logic                  rd_valid_q;
  logic   [   CNT_W-1:0] rd_count_q;
  logic                  rd_eob_q;
  logic                  rd_last_q;
  logic   [    DQ_W-1:0] dq_push_data;
  logic   [    DQ_W-1:0] dq_pop_data;
  logic   [DQ_LVL_W-1:0] dq_level;
  logic                  dq_push_ready;

  // Parameter checks
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_tokbuf_pp: N_TOK must be 4 or 8");
  end
  if ((DEPTH < 256) || (DEPTH > 32768) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_check_depth
    $error("amp_tokbuf_pp: DEPTH must be a power of two, 256 .. 32768");
  end

  // ---------------------------------------------------------------------------------------------
  // Fill: rotation into the open row
  // ---------------------------------------------------------------------------------------------
  assign wp_lo = wp_q[LN-1:0];
  assign wp_row = wp_q[LN+:ROW_W];
  assign f_end = wp_q + WP_W'(f_count_i);
  assign f_end_m1 = (WP_W - 1)'(f_end - WP_W'(1));
  assign row_fill = (LN + 1)'(wp_lo) + (LN + 1)'(f_count_i);
  assign row_done = row_fill[LN];
  assign part_row = (f_eob_i || f_last_i) && (row_fill[LN-1:0] != '0);

  // Row position p takes slot (p - wp) mod N_TOK of the beat; positions below wp mod N_TOK keep
  // the open row's tokens. After a completed row the positions below the new wp mod N_TOK hold
  // the beat's remainder, which is the rotated beat itself.
  always_comb begin
    for (int unsigned p = 0; p < N_TOK; p++) begin
      logic [LN-1:0] slot;
      slot = LN'(p) - wp_lo;
      rot[p] = f_tok_i[slot];
      merged[p] = (LN'(p) < wp_lo) ? asm_q[p] : rot[p];
    end
  end

  // Rows pushed by a beat: the completed row (merged), then on a close the partial row that is
  // left (the remainder after a completed row, or the merged open row).
  assign push_a = f_fire && (row_done || part_row);
  assign push_b = f_fire && row_done && part_row;
  assign push_a_addr = {fill_half_q, wp_row};
  assign push_b_addr = {fill_half_q, wp_row + ROW_W'(1)};
  assign wq_push_n = WQ_LVL_W'(row_done || part_row) + WQ_LVL_W'(row_done && part_row);

  // ---------------------------------------------------------------------------------------------
  // Fill handshake and state
  // ---------------------------------------------------------------------------------------------
  assign wq_level = WQ_LVL_W'(wq_valid_q[0]) + WQ_LVL_W'(wq_valid_q[1]);
  assign wq_kept = wq_valid_q[1] ? WQ_LVL_W'(1) : WQ_LVL_W'(0);
  // The queue writes its head every cycle, so a beat fits when the entries left after this
  // cycle's write and its own rows are at most two.
  assign f_ready_o = !full_q[fill_half_q] && !hist_held_i[fill_half_q] &&
                     (32'(wq_kept) + 32'(wq_push_n) <= WQ_DEPTH);
  assign f_fire = f_valid_i && f_ready_o;
  assign f_close = f_fire && (f_eob_i || f_last_i);
  assign f_fire_o = f_fire;
  assign f_close_o = f_close;
  assign f_half_o = fill_half_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wp_q <= '0;
      fill_half_q <= 1'b0;
    end else if (f_close) begin
      wp_q <= '0;
      fill_half_q <= !fill_half_q;
    end else if (f_fire) begin
      wp_q <= f_end;
    end
  end

  // The open row after the beat; after a close the next block starts a new row (wp = 0), so
  // the register's content is not used.
  always_ff @(posedge clk_i) begin
    if (f_fire) begin
      for (int unsigned p = 0; p < N_TOK; p++) begin
        asm_q[p] <= row_done ? rot[p] : merged[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_close) begin
      d_last_row_q[fill_half_q] <= f_end_m1[LN+:ROW_W];
      d_last_cnt_q[fill_half_q] <= CNT_W'(f_end_m1[LN-1:0]) + CNT_W'(1);
      d_eob_q[fill_half_q] <= f_eob_i;
      d_last_q[fill_half_q] <= f_last_i;
      d_empty_q[fill_half_q] <= (f_end == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write queue: two entries in flops, shifted toward the head. The head is written in every
  // cycle it is valid; pushed rows go behind the entry that is kept.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
    end else begin
      wq_valid_q[0] <= wq_valid_q[1] || push_a;
      wq_valid_q[1] <= (wq_valid_q[1] && push_a) || push_b;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_valid_q[1]) begin
      wq_addr_q[0] <= wq_addr_q[1];
      wq_data_q[0] <= wq_data_q[1];
    end else if (push_a) begin
      wq_addr_q[0] <= push_a_addr;
      wq_data_q[0] <= merged;
    end
    if (wq_valid_q[1] && push_a) begin
      wq_addr_q[1] <= push_a_addr;
      wq_data_q[1] <= merged;
    end else if (push_b) begin
      wq_addr_q[1] <= push_b_addr;
      wq_data_q[1] <= rot;
    end
  end

  assign ram_we_o = wq_valid_q[0];
  assign ram_waddr_o = wq_addr_q[0];
  assign ram_wdata_o = wq_data_q[0];

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      wq_pend[h] = (wq_valid_q[0] && (wq_addr_q[0][RAM_AW-1] == h[0])) ||
                   (wq_valid_q[1] && (wq_addr_q[1][RAM_AW-1] == h[0]));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Drain: a closed half drains once its rows are written; the encoder holds a block's tokens
  // (tok_out.ready low) until it has the block's type and code table.
  // ---------------------------------------------------------------------------------------------
  assign dr_issue = full_q[drain_half_q] && !wq_pend[drain_half_q] &&
                    (32'(dq_level) + 32'(rd_valid_q) < DQ_DEPTH);
  assign dr_last_row = d_empty_q[drain_half_q] || (dr_row_q == d_last_row_q[drain_half_q]);

  always_comb begin
    if (d_empty_q[drain_half_q]) begin
      dr_count = '0;
    end else if (dr_last_row) begin
      dr_count = d_last_cnt_q[drain_half_q];
    end else begin
      dr_count = CNT_W'(N_TOK);
    end
  end

  assign ram_re_o = dr_issue;
  assign ram_raddr_o = {drain_half_q, dr_row_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_half_q <= 1'b0;
      dr_row_q <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= dr_issue;
      if (dr_issue) begin
        if (dr_last_row) begin
          drain_half_q <= !drain_half_q;
          dr_row_q <= '0;
        end else begin
          dr_row_q <= dr_row_q + ROW_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dr_issue) begin
      rd_count_q <= dr_count;
      rd_eob_q   <= dr_last_row && d_eob_q[drain_half_q];
      rd_last_q  <= dr_last_row && d_last_q[drain_half_q];
    end
  end

  // Full flags: set by the fill's close, cleared by the drain's last read. The two act on
  // different halves in any one cycle (the fill's half is empty, the drain's is full).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (f_close && (fill_half_q == h[0])) begin
          full_q[h] <= 1'b1;
        end else if (dr_issue && dr_last_row && (drain_half_q == h[0])) begin
          full_q[h] <= 1'b0;
        end
      end
    end
  end

  // Drain queue: RAM data one cycle after the read, with the row's count and flags.
  assign dq_push_data = {rd_last_q, rd_eob_q, rd_count_q, ram_rdata_i};

  amp_fifo_sync #(
    .WIDTH(DQ_W),
    .DEPTH(DQ_DEPTH)
  ) u_dq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rd_valid_q),
    .push_ready_o(dq_push_ready),
    .push_data_i (dq_push_data),
    .pop_valid_o (dq_valid_o),
    .pop_ready_i (dq_ready_i),
    .pop_data_o  (dq_pop_data),
    .level_o     (dq_level)
  );

  assign {dq_last_o, dq_eob_o, dq_count_o, dq_tok_o} = dq_pop_data;
  assign idle_o = (full_q == '0) && (wq_level == '0) && !rd_valid_q && (dq_level == '0);
endmodule : amp_tokbuf_pp
