// amp_ilane_copy: copy engine of the inflate lane. Turns literal, copy and end commands into
// output beats of up to 16 bytes per cycle, keeping 32 KiB of history in 16 byte-wide banks.
// S1 (beat register): a copy is split into beats of up to 16 bytes, its first beat straight
// from the command; a distance beyond the bytes produced (count saturating at 32768) becomes an
// end beat with dist_err_o and the bit offset in dist_off_o. S1 -> S2: for a distance below 48
// the recent-output index of every byte is formed from the registered distance (distances below
// 16 through a constant replicate table of pattern phases) and registered. S2: for a distance
// of 48 or more the banks (read when the beat entered S2) give the bytes, rotated by the source
// address; for a shorter one the recent-output register (last 48 bytes, updated as each beat
// leaves S2) does, which bypasses the history writes still in flight. S3: output register; the
// beat is written to the banks in its first cycle there. Hazard: beats B-1 and B-2 (32 bytes)
// may be unwritten when B reads the banks, and every source byte of a distance >= 48 is older.
// History commands (context restore) are written like literals but give no beat; save commands
// (context save, accepted also after the end beat) read up to 16 history bytes like a copy but
// write nothing, move no position and give a beat marked ctx.
// Debug reads (dbg_req_i, only while idle_o): every bank at row dbg_row_i, the 16 bytes on
// dbg_data_o one cycle later, through the banks' own read port.
// No RAM-to-RAM path. Handshakes: command valid/ready (pop), beat valid/ready; latency 3
// cycles; one beat per cycle.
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
  localparam int unsigned NBANK = LANE_BYTES;
  localparam int unsigned ROWS = IHIST_BYTES / NBANK;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned HA_W = $clog2(IHIST_BYTES);  // history address, 15 bits
  localparam int unsigned RB = 48;  // recent-output bytes
  localparam logic [15:0] RAM_MIN_DIST = 16'd48;
  localparam logic [15:0] HIST_MAX = 16'(IHIST_BYTES);

  localparam int unsigned REP_DMAX = 16;  // distances below it replicate their pattern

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
  logic         [       3:0]      s2_rot_q;
  logic                           s2_ram_q;
  logic         [LANE_W-1:0]      s2_data_q;
  logic                           s2_derr_q;
  logic                           s2_hist_q;
  logic                           s2_ctx_q;
  logic         [ NBANK-1:0][7:0] bank_rd;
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
  // History banks: read on S1 -> S2, written from S3 in its first cycle
  // -------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic [      3:0] ridx;
    logic [ROW_W-1:0] rrow;
    logic [      3:0] widx;
    logic [ROW_W-1:0] wrow;
    logic             we;

    // Bank b holds the source byte at a0 + ((b - a0) mod 16); its row is that address / 16.
    assign ridx = 4'(b) - s1_a0_q[3:0];
    assign rrow = ROW_W'((s1_a0_q + HA_W'(ridx)) >> 4);
    assign widx = 4'(b) - s3_w_q[3:0];
    assign wrow = ROW_W'((s3_w_q + HA_W'(widx)) >> 4);
    assign we   = s3_valid_q & s3_fresh_q & ~s3_ctx_q & (NB_W'(widx) < s3_n_q);

    amp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(8)
    ) u_hist (
      .clk_i     (clk_i),
      .we_i      (we),
      .waddr_i   (wrow),
      .wdata_i   (s3_out_q[widx]),
      .re_i      (s1_adv && (s1_kind_q == B_COPY) && (s1_d_q >= RAM_MIN_DIST)),
      .raddr_i   (rrow),
      .rdata_o   (bank_rd[b]),
      .dbg_req_i (dbg_req_i),
      .dbg_addr_i(dbg_row_i)
    );
  end

  // -------------------------------------------------------------------------------------------
  // Recent-byte selection for distances below RAM_MIN_DIST, formed in S1 from the registered
  // distance. Byte i of a beat at distance d is the recent byte d back from it: index
  // RB - d + i for d >= 16. Below 16 the d-byte pattern repeats: index RB - d + (i mod d), the
  // phase i mod d coming from a constant replicate table indexed by d.
  // -------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NBANK; i++) begin
      logic [3:0] phase;
      phase = (s1_d_q < 16'(REP_DMAX)) ? REP_PHASE[s1_d_q[3:0]][i] : 4'(i);
      s1_sel[i] = 6'(RB) - 6'(s1_d_q[5:0]) + 6'(phase);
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
      s2_ram_q  <= (s1_d_q >= RAM_MIN_DIST);
      s2_sel_q  <= s1_sel;
      s2_data_q <= s1_data_q;
      s2_derr_q <= s1_derr_q;
      s2_hist_q <= s1_hist_q;
      s2_ctx_q  <= s1_ctx_q;
    end
  end

  // Byte i of a copy: from bank (a0 + i) mod 16, or from the recent bytes at the index that S1
  // selected (s2_sel_q).
  always_comb begin
    for (int unsigned i = 0; i < NBANK; i++) begin
      if (s2_kind_q == B_LIT) begin
        s2_out[i] = s2_data_q[8*i+:8];
      end else if (s2_ram_q) begin
        s2_out[i] = bank_rd[4'(i)+s2_rot_q];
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
  assign dbg_data_o      = bank_rd;
endmodule : amp_ilane_copy
