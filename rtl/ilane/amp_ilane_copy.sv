// amp_ilane_copy: copy engine of the inflate lane. Turns literal, copy and end commands into
// output beats of up to 16 bytes per cycle, keeping 32 KiB of history in aligned 16-byte rows:
// two 1R1W RAMs of 1,024 x 128 bits, even and odd rows, filled row by row from an assembly
// register. S1 (beat register): a copy is split into beats of up to 16 bytes, its first beat
// straight from the command; a distance beyond the bytes produced (count saturating at 32768)
// becomes an end beat with dist_err_o and the bit offset in dist_off_o. S1 -> S2: both RAMs are
// read (the two rows holding the 16 source bytes, one even and one odd) for a distance of 48 or
// more; the recent-output index of every byte (distances below 16 through a constant replicate
// table of pattern phases) and which bytes come from it are registered. S2: the two rows rotated
// by the source address; bytes less than 48 back (distances 48 to 63) and every byte of a shorter
// distance from the recent-output register (last 48 bytes, updated as each beat leaves S2), which
// bypasses the bytes not yet in a row. S3: output register; in its first cycle the beat goes into
// the assembly register, and a row it completes is written. Hazard: the assembly register's
// partial row and beats B-1 and B-2 (47 bytes in all) may be outside the RAMs when B reads them.
// History commands (context restore) are written like literals but give no beat; save commands
// (context save, accepted also after the end beat) read up to 16 history bytes like a copy but
// write nothing, move no position and give a beat marked ctx.
// Debug reads (dbg_req_i, only while idle_o): row dbg_row_i, the 16 bytes on dbg_data_o one
// cycle later (the assembly register's bytes for its partial row). No RAM-to-RAM path.
// Handshakes: command valid/ready (pop), beat valid/ready; latency 3 cycles; one beat per cycle.
module amp_ilane_copy
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               clr_i,
  // Commands
  input  logic               cmd_valid_i,
  output logic               cmd_ready_o,
  input  cmd_t               cmd_i,
  // Beats
  output logic               beat_valid_o,
  input  logic               beat_ready_i,
  output beat_t              beat_o,
  // Offset of the distance that went too far
  output logic  [ POS_W-1:0] dist_off_o,
  // Debug reads of the history (16 bytes of one row of every bank)
  output logic               idle_o,
  input  logic               dbg_req_i,
  input  logic  [HROW_W-1:0] dbg_row_i,
  output logic  [LANE_W-1:0] dbg_data_o
);
  localparam int unsigned NBANK = LANE_BYTES;  // bytes of a history row
  localparam int unsigned ROWS = IHIST_BYTES / NBANK;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned HROWS = ROWS / 2;  // rows of each RAM (even, odd)
  localparam int unsigned HR_W = ROW_W - 1;
  localparam int unsigned HA_W = $clog2(IHIST_BYTES);  // history address, 15 bits
  localparam int unsigned RB = 48;  // recent-output bytes
  // A distance of RAM_MIN_DIST or more reads the RAMs; below RAM_ALL_DIST the bytes less than
  // RB back still come from the recent-output register.
  localparam logic [15:0] RAM_MIN_DIST = 16'(RB);
  localparam logic [15:0] RAM_ALL_DIST = 16'(RB + NBANK);
  localparam logic [15:0] HIST_MAX = 16'(IHIST_BYTES);

  localparam int unsigned REP_DMAX = 16;  // distances below it replicate their pattern

  // Parameter checks: the history is a whole, even number of rows of one beat.
  if ((ROWS * NBANK != IHIST_BYTES) || (ROWS < 4) || (2 ** ROW_W != ROWS)) begin : g_param_check
    $error("amp_ilane_copy: IHIST_BYTES must be a power-of-two number of 16-byte rows");
  end

  // Replicate table: entry [d][i] is the pattern phase i mod d of byte i of a beat at distance
  // d (1 .. 15; row 0 unused). Elaboration-time constant, built with a pattern pointer that
  // wraps to 0 when it reaches d; no divider or modulo in hardware.
  typedef logic [REP_DMAX-1:0][LANE_BYTES-1:0][3:0] rep_table_t;
  function automatic rep_table_t rep_table();
    rep_table_t t;
    t = '0;
    for (int unsigned d = 1; d < REP_DMAX; d++) begin
      int unsigned ph;
      ph = 0;
      for (int unsigned i = 0; i < LANE_BYTES; i++) begin
        t[d][i] = 4'(ph);
        ph = (ph + 1 == d) ? 0 : ph + 1;
      end
    end
    return t;
  endfunction
  localparam rep_table_t REP_PHASE = rep_table();

  typedef enum logic [1:0] {
    B_LIT,
    B_COPY,
    B_END
  } bkind_e;

  // S1 beat
  logic                           s1_valid_q;
  bkind_e                         s1_kind_q;
  logic         [  NB_W-1:0]      s1_n_q;
  logic         [  HA_W-1:0]      s1_w_q;
  logic         [      15:0]      s1_d_q;
  logic         [  HA_W-1:0]      s1_a0_q;
  logic         [LANE_W-1:0]      s1_data_q;
  logic                           s1_derr_q;
  logic                           s1_hist_q;
  logic                           s1_ctx_q;
  // S2
  logic                           s2_valid_q;
  bkind_e                         s2_kind_q;
  logic         [  NB_W-1:0]      s2_n_q;
  logic         [  HA_W-1:0]      s2_w_q;
  logic         [ NBANK-1:0][5:0] s1_sel;
  logic         [ NBANK-1:0][5:0] s2_sel_q;
  logic         [ NBANK-1:0]      s1_rec;
  logic         [ NBANK-1:0]      s2_rec_q;
  logic         [       3:0]      s2_rot_q;
  logic                           s2_odd_q;
  logic                           s2_ram_q;
  logic         [LANE_W-1:0]      s2_data_q;
  logic                           s2_derr_q;
  logic                           s2_hist_q;
  logic                           s2_ctx_q;
  logic                           h_re;
  logic         [  HR_W-1:0]      h_raddr_even;
  logic         [  HR_W-1:0]      h_raddr_odd;
  logic         [ NBANK-1:0][7:0] rd_even;
  logic         [ NBANK-1:0][7:0] rd_odd;
  logic         [ NBANK-1:0][7:0] rd_lo;
  logic         [ NBANK-1:0][7:0] rd_hi;
  logic         [ NBANK-1:0][7:0] s2_out;
  logic         [    RB-1:0][7:0] recent_q;
  // S3
  logic                           s3_valid_q;
  logic                           s3_fresh_q;
  logic                           s3_end_q;
  logic                           s3_derr_q;
  logic                           s3_hist_q;
  logic                           s3_ctx_q;
  logic         [  NB_W-1:0]      s3_n_q;
  logic         [  HA_W-1:0]      s3_w_q;
  logic         [ NBANK-1:0][7:0] s3_out_q;
  // Row assembly and writes
  logic         [ NBANK-1:0][7:0] w_rot;
  logic         [ NBANK-1:0][7:0] w_row;
  logic                           w_merge;
  logic                           w_full;
  logic         [ ROW_W-1:0]      w_rowidx;
  logic         [ NBANK-1:0][7:0] asm_q;
  logic         [  HA_W-1:0]      asm_pos_q;
  // Debug reads
  logic                           dbg_odd_q;
  logic                           dbg_hit_q;
  logic         [       3:0]      dbg_fill_q;
  logic         [ NBANK-1:0][7:0] dbg_row;
  // Command split
  logic                           busy_q;
  logic                           halt_q;
  logic         [       8:0]      rem_q;
  logic         [      15:0]      dist_q;
  logic         [  HA_W-1:0]      wpos_q;
  logic         [      15:0]      wcnt_q;
  logic         [ POS_W-1:0]      dist_off_q;
  copy_fields_t                   cf;
  logic                           gen;
  logic                           gen_ok;
  bkind_e                         g_kind;
  logic         [  NB_W-1:0]      g_n;
  logic         [      15:0]      g_d;
  logic                           g_derr;
  logic                           g_hist;
  logic                           g_ctx;
  logic         [       8:0]      g_len;
  logic                           g_pop;
  // Stage flow
  logic                           s3_free;
  logic                           s2_free;
  logic                           s1_free;
  logic                           s2_adv;
  logic                           s1_adv;

  // A history beat of a restore leaves S3 without a handshake (it is written in its first cycle).
  assign s3_free = ~s3_valid_q | beat_ready_i | s3_hist_q;
  assign s2_adv = s2_valid_q & s3_free;
  assign s2_free = ~s2_valid_q | s3_free;
  assign s1_adv = s1_valid_q & s2_free;
  assign s1_free = ~s1_valid_q | s2_free;

  // -------------------------------------------------------------------------------------------
  // Beat generation into S1
  // -------------------------------------------------------------------------------------------
  assign cf = copy_fields_t'(cmd_i.data[$bits(copy_fields_t)-1:0]);

  always_comb begin
    g_kind = B_LIT;
    g_n    = cmd_i.n;
    g_d    = dist_q;
    g_derr = 1'b0;
    g_len  = rem_q;
    g_pop  = 1'b0;
    g_hist = 1'b0;
    g_ctx  = 1'b0;
    gen_ok = 1'b0;
    if (halt_q) begin
      // After the end beat only save commands are taken.
      if (cmd_valid_i && (cmd_i.kind == CMD_SAVE)) begin
        gen_ok = 1'b1;
        g_pop  = 1'b1;
        g_ctx  = 1'b1;
        g_kind = B_COPY;
        g_d    = cf.distance;
        g_n    = NB_W'(cf.len);
      end
    end else begin
      if (busy_q) begin
        gen_ok = 1'b1;
        g_kind = B_COPY;
        g_n    = (rem_q > 9'd16) ? NB_W'(16) : NB_W'(rem_q);
        g_pop  = (rem_q <= 9'd16);
      end else if (cmd_valid_i) begin
        gen_ok = 1'b1;
        g_pop  = 1'b1;
        case (cmd_i.kind)
          CMD_COPY: begin
            g_d   = cf.distance;
            g_len = cf.len;
            if (cf.distance > wcnt_q) begin
              g_kind = B_END;
              g_derr = 1'b1;
              g_n    = '0;
            end else begin
              g_kind = B_COPY;
              g_n    = (cf.len > 9'd16) ? NB_W'(16) : NB_W'(cf.len);
              g_pop  = (cf.len <= 9'd16);
            end
          end
          CMD_END: begin
            g_kind = B_END;
            g_n    = '0;
          end
          CMD_HIST: begin
            g_kind = B_LIT;
            g_hist = 1'b1;
          end
          CMD_SAVE: begin
            g_kind = B_COPY;
            g_ctx  = 1'b1;
            g_d    = cf.distance;
            g_n    = NB_W'(cf.len);
          end
          default: g_kind = B_LIT;
        endcase
      end
    end
  end

  assign gen = gen_ok & s1_free;
  assign cmd_ready_o = gen & g_pop;

  // Control of the split: a copy longer than 16 bytes stays in busy_q / rem_q / dist_q and
  // its command is popped with its last beat.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      busy_q <= 1'b0;
      halt_q <= 1'b0;
      wpos_q <= '0;
      wcnt_q <= '0;
    end else if (gen && !g_ctx) begin
      busy_q <= (g_kind == B_COPY) & ~g_pop;
      halt_q <= (g_kind == B_END);
      wpos_q <= wpos_q + HA_W'(g_n);
      wcnt_q <= ((wcnt_q + 16'(g_n)) > HIST_MAX) ? HIST_MAX : (wcnt_q + 16'(g_n));
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen && (g_kind == B_COPY) && !g_ctx) begin
      rem_q  <= g_len - 9'(g_n);
      dist_q <= g_d;
    end
    if (gen && g_derr) begin
      dist_off_q <= cf.off;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      s1_valid_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q <= gen;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen) begin
      s1_kind_q <= g_kind;
      s1_n_q    <= g_n;
      s1_w_q    <= wpos_q;
      s1_d_q    <= g_d;
      s1_a0_q   <= wpos_q - HA_W'(g_d);
      s1_data_q <= cmd_i.data;
      s1_derr_q <= g_derr;
      s1_hist_q <= g_hist;
      s1_ctx_q  <= g_ctx;
    end
  end

  // -------------------------------------------------------------------------------------------
  // History rows: read on S1 -> S2, written from S3 in its first cycle
  // -------------------------------------------------------------------------------------------
  // The 16 source bytes from a0 lie in rows a0 / 16 and a0 / 16 + 1 (the second unused for an
  // aligned a0): one even and one odd row. The odd RAM's index is (a0 / 16) / 2 for both, the
  // even RAM's (a0 / 16 + 1) / 2; s2_odd_q says that the lower row is the odd one.
  assign h_re = s1_adv & (s1_kind_q == B_COPY) & (s1_d_q >= RAM_MIN_DIST);
  assign h_raddr_odd = s1_a0_q[HA_W-1-:HR_W];
  assign h_raddr_even = s1_a0_q[HA_W-1-:HR_W] + HR_W'(s1_a0_q[4]);

  // Rows are filled in order: a beat of n bytes at write position w puts byte k of the row w / 16
  // at k = (w + i) mod 16. Bytes below w mod 16 come from the assembly register; a beat that
  // reaches the row's end completes it (one row per beat at most, n <= 16) and is written, and
  // its bytes past the row start the next one in the assembly register.
  always_comb begin
    for (int unsigned k = 0; k < NBANK; k++) begin
      w_rot[k] = s3_out_q[4'(k)-s3_w_q[3:0]];
      w_row[k] = (4'(k) < s3_w_q[3:0]) ? asm_q[k] : w_rot[k];
    end
  end

  assign w_merge  = s3_valid_q & s3_fresh_q & ~s3_ctx_q & (s3_n_q != '0);
  assign w_full   = w_merge & ((5'(s3_w_q[3:0]) + 5'(s3_n_q)) >= 5'(NBANK));
  assign w_rowidx = s3_w_q[HA_W-1-:ROW_W];

  amp_ram_1r1w #(
    .DEPTH(HROWS),
    .WIDTH(NBANK * 8)
  ) u_hist_even (
    .clk_i     (clk_i),
    .we_i      (w_full && !w_rowidx[0]),
    .waddr_i   (w_rowidx[ROW_W-1:1]),
    .wdata_i   (w_row),
    .re_i      (h_re),
    .raddr_i   (h_raddr_even),
    .rdata_o   (rd_even),
    .dbg_req_i (dbg_req_i),
    .dbg_addr_i(dbg_row_i[ROW_W-1:1])
  );

  amp_ram_1r1w #(
    .DEPTH(HROWS),
    .WIDTH(NBANK * 8)
  ) u_hist_odd (
    .clk_i     (clk_i),
    .we_i      (w_full && w_rowidx[0]),
    .waddr_i   (w_rowidx[ROW_W-1:1]),
    .wdata_i   (w_row),
    .re_i      (h_re),
    .raddr_i   (h_raddr_odd),
    .rdata_o   (rd_odd),
    .dbg_req_i (dbg_req_i),
    .dbg_addr_i(dbg_row_i[ROW_W-1:1])
  );

  // Assembly register: the bytes of the row being filled, below asm_pos_q mod 16. It and its
  // position are kept past clr_i, so that a debug read after the job still sees the last
  // partial row; the next job's first beat starts a row at position 0.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      asm_pos_q <= '0;
    end else if (w_merge) begin
      asm_pos_q <= s3_w_q + HA_W'(s3_n_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_merge) begin
      asm_q <= w_full ? w_rot : w_row;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Recent-byte selection for distances below RAM_MIN_DIST, formed in S1 from the registered
  // distance. Byte i of a beat at distance d is the recent byte d back from it: index
  // RB - d + i for d >= 16. Below 16 the d-byte pattern repeats: index RB - d + (i mod d), the
  // phase i mod d coming from a constant replicate table indexed by d.
  // -------------------------------------------------------------------------------------------
  // For a distance of RAM_MIN_DIST up to RAM_ALL_DIST the bytes i >= d - RB (less than RB back)
  // take the same recent index, the others come from the rows (s1_rec).
  always_comb begin
    for (int unsigned i = 0; i < NBANK; i++) begin
      logic [3:0] phase;
      phase = (s1_d_q < 16'(REP_DMAX)) ? REP_PHASE[s1_d_q[3:0]][i] : 4'(i);
      s1_sel[i] = 6'(RB) - 6'(s1_d_q[5:0]) + 6'(phase);
      s1_rec[i] = (s1_d_q < RAM_ALL_DIST) & ((16'(i) + 16'(RB)) >= s1_d_q);
    end
  end

  // -------------------------------------------------------------------------------------------
  // S2: assembly
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      s2_valid_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= s1_adv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s2_kind_q <= s1_kind_q;
      s2_n_q    <= s1_n_q;
      s2_w_q    <= s1_w_q;
      s2_rot_q  <= s1_a0_q[3:0];
      s2_odd_q  <= s1_a0_q[4];
      s2_ram_q  <= (s1_d_q >= RAM_MIN_DIST);
      s2_sel_q  <= s1_sel;
      s2_rec_q  <= s1_rec;
      s2_data_q <= s1_data_q;
      s2_derr_q <= s1_derr_q;
      s2_hist_q <= s1_hist_q;
      s2_ctx_q  <= s1_ctx_q;
    end
  end

  // Byte i of a copy: byte (a0 mod 16) + i of the lower row and the upper row read, or the
  // recent byte at the index that S1 selected (s2_sel_q): for every byte of a distance below
  // RAM_MIN_DIST, and for the bytes less than RB back (s2_rec_q) of a distance below
  // RAM_ALL_DIST, which may not be in a row yet.
  assign rd_lo = s2_odd_q ? rd_odd : rd_even;
  assign rd_hi = s2_odd_q ? rd_even : rd_odd;

  always_comb begin
    logic [2*NBANK-1:0][7:0] two_rows;
    two_rows = {rd_hi, rd_lo};
    for (int unsigned i = 0; i < NBANK; i++) begin
      if (s2_kind_q == B_LIT) begin
        s2_out[i] = s2_data_q[8*i+:8];
      end else if (s2_ram_q && !s2_rec_q[i]) begin
        s2_out[i] = two_rows[5'(i)+5'(s2_rot_q)];
      end else begin
        s2_out[i] = recent_q[s2_sel_q[i]];
      end
    end
  end

  // Recent bytes: the last RB output bytes, recent_q[RB-1] the newest (not moved by a save).
  always_ff @(posedge clk_i) begin
    if (s2_adv && !s2_ctx_q) begin
      for (int unsigned j = 0; j < RB; j++) begin
        if (6'(j) >= 6'(RB) - 6'(s2_n_q)) begin
          recent_q[j] <= s2_out[4'(6'(j)+6'(s2_n_q)-6'(RB))];
        end else begin
          recent_q[j] <= recent_q[6'(j)+6'(s2_n_q)];
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // S3: output register
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      s3_valid_q <= 1'b0;
      s3_fresh_q <= 1'b0;
    end else begin
      if (s3_free) begin
        s3_valid_q <= s2_adv;
      end
      s3_fresh_q <= s2_adv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_adv) begin
      s3_end_q  <= (s2_kind_q == B_END);
      s3_derr_q <= s2_derr_q;
      s3_n_q    <= s2_n_q;
      s3_w_q    <= s2_w_q;
      s3_out_q  <= s2_out;
      s3_hist_q <= s2_hist_q;
      s3_ctx_q  <= s2_ctx_q;
    end
  end

  assign beat_valid_o    = s3_valid_q & ~s3_hist_q;
  assign beat_o.ctx      = s3_ctx_q;
  assign beat_o.is_end   = s3_end_q;
  assign beat_o.dist_err = s3_derr_q;
  assign beat_o.n        = s3_n_q;
  assign beat_o.data     = s3_out_q;
  assign dist_off_o      = dist_off_q;
  // Nothing in the stages or being split: the banks' read port is free for a debug read.
  assign idle_o          = ~busy_q & ~s1_valid_q & ~s2_valid_q & ~s3_valid_q;

  // Debug read: the row's RAM, and the assembly register's bytes when it is the partial row.
  always_ff @(posedge clk_i) begin
    if (dbg_req_i) begin
      dbg_odd_q  <= dbg_row_i[0];
      dbg_hit_q  <= (dbg_row_i == asm_pos_q[HA_W-1-:ROW_W]);
      dbg_fill_q <= asm_pos_q[3:0];
    end
  end

  assign dbg_row = dbg_odd_q ? rd_odd : rd_even;

  always_comb begin
    for (int unsigned k = 0; k < NBANK; k++) begin
      dbg_data_o[8*k+:8] = (dbg_hit_q && (4'(k) < dbg_fill_q)) ? asm_q[k] : dbg_row[k];
    end
  end
endmodule : amp_ilane_copy
