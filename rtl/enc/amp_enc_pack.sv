// amp_enc_pack: code lookup and bit concatenation of one pipeline beat, N_TOK slots.
// E2: per slot the fixed code fields and extra bits (amp_enc_code); for a dynamic beat the
// symbols read the slot's code table copies (lk_*, data at E2). E3: per slot the token's bit
// string, at most 48 bits (codes and extra bits shifted by the running length), the fixed block
// header in front of slot 0; a control beat cuts its payload into 32-bit slots. M1 ..
// M(log2 N_TOK): merge tree, each level turns pairs into lo | (hi << len(lo)); the last level
// adds the fixed end-of-block length (seven zero bits). Every string is zero above its length.
// All stages move under one enable (pipe_en_i); out_valid_o is the last stage's valid.
// Latency: 2 + log2(N_TOK) cycles from E1 to the output.
module amp_enc_pack
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK   = SRV_CLANE_BYTES,
  localparam int unsigned CNT_W   = $clog2(N_TOK + 1),
  localparam int unsigned CTL_W   = N_TOK * 32,         // control beat payload bits
  localparam int unsigned CBITS_W = $clog2(CTL_W + 1),
  localparam int unsigned ENT_W   = MAX_CODE_LEN + 4,   // code table entry: length, code
  localparam int unsigned LEAF_W  = 48,                 // slot string
  localparam int unsigned V_W     = N_TOK * LEAF_W,     // merged string
  localparam int unsigned VLEN_W  = $clog2(V_W + 8)     // merged length, with EOB
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            pipe_en_i,
  // Stage E1
  input  logic                            e1_valid_i,
  input  logic                            e1_ctl_i,
  input  token_t [  N_TOK-1:0]            e1_tok_i,
  input  logic   [  CNT_W-1:0]            e1_count_i,
  input  logic                            e1_hdr_i,
  input  logic                            e1_eob_i,
  input  logic                            e1_align_i,
  input  logic                            e1_eos_i,
  input  logic   [  CTL_W-1:0]            e1_data_i,
  input  logic   [CBITS_W-1:0]            e1_bits_i,
  input  logic                            e1_dyn_i,     // token beat of a dynamic block
  input  logic                            e1_thalf_i,   // its code table half
  // Code table lookups (issued as the beat leaves E1; data at E2)
  output logic                            lk_re_o,
  output logic                            lk_half_o,
  output logic   [  N_TOK-1:0][      8:0] lk_ll_o,
  output logic   [  N_TOK-1:0][      4:0] lk_d_o,
  input  logic   [  N_TOK-1:0][ENT_W-1:0] lk_ll_i,
  input  logic   [  N_TOK-1:0][ENT_W-1:0] lk_d_i,
  output logic                            lk_busy_o,    // E2 uses the lookups' read data
  // Merged beat
  output logic                            out_valid_o,
  output logic   [    V_W-1:0]            out_val_o,
  output logic   [ VLEN_W-1:0]            out_len_o,
  output logic                            out_align_o,
  output logic                            out_eos_o
);
  localparam int unsigned LN = $clog2(N_TOK);
  localparam int unsigned SLEN_W = 6;  // slot length, 0 .. 48
  localparam logic [2:0] HDR_FIXED = 3'b010;  // BFINAL 0, BTYPE 01 from the least significant

  // E2: code fields per slot
  logic                           e2_valid_q;
  logic                           e2_ctl_q;
  logic                           e2_hdr_q;
  logic                           e2_eob_q;
  logic                           e2_align_q;
  logic                           e2_eos_q;
  logic                           e2_dyn_q;
  logic [  N_TOK-1:0]             e2_sv_q;  // slot holds a token
  logic [  N_TOK-1:0]             e2_ism_q;  // the token is a match
  logic [  CTL_W-1:0]             e2_data_q;
  logic [CBITS_W-1:0]             e2_bits_q;
  logic [  N_TOK-1:0][       8:0] e2_lc_rev_q;
  logic [  N_TOK-1:0][       3:0] e2_lc_len_q;
  logic [  N_TOK-1:0][       4:0] e2_le_val_q;
  logic [  N_TOK-1:0][       2:0] e2_le_len_q;
  logic [  N_TOK-1:0][       4:0] e2_dc_rev_q;
  logic [  N_TOK-1:0][       2:0] e2_dc_len_q;
  logic [  N_TOK-1:0][      12:0] e2_de_val_q;
  logic [  N_TOK-1:0][       3:0] e2_de_len_q;
  logic [  N_TOK-1:0][       8:0] ll_sym;
  logic [  N_TOK-1:0][       4:0] d_sym;
  logic [  N_TOK-1:0][       8:0] lc_rev;
  logic [  N_TOK-1:0][       3:0] lc_len;
  logic [  N_TOK-1:0][       4:0] le_val;
  logic [  N_TOK-1:0][       2:0] le_len;
  logic [  N_TOK-1:0][       4:0] dc_rev;
  logic [  N_TOK-1:0][       2:0] dc_len;
  logic [  N_TOK-1:0][      12:0] de_val;
  logic [  N_TOK-1:0][       3:0] de_len;
  // E3 and merge levels: level 0 is E3; level l holds N_TOK >> l strings of LEAF_W << l bits
  logic [    V_W-1:0]             slot_val;
  logic [  N_TOK-1:0][VLEN_W-1:0] slot_len;
  logic [    V_W-1:0]             lv_val_q                          [LN+1];
  logic [  N_TOK-1:0][VLEN_W-1:0] lv_len_q                          [LN+1];
  logic                           lv_valid_q                        [LN+1];
  logic                           lv_eob_q                          [LN+1];
  logic                           lv_align_q                        [LN+1];
  logic                           lv_eos_q                          [LN+1];

  // Parameter checks
  if ((N_TOK != 4) && (N_TOK != 8)) begin : g_check_ntok
    $error("amp_enc_pack: N_TOK must be 4 or 8");
  end

  // ---------------------------------------------------------------------------------------------
  // E2: fixed-code lookup; slots at or above count give empty fields
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < N_TOK; i++) begin : g_code
    amp_enc_code u_code (
      .tok_i   (e1_tok_i[i]),
      .lc_rev_o(lc_rev[i]),
      .lc_len_o(lc_len[i]),
      .le_val_o(le_val[i]),
      .le_len_o(le_len[i]),
      .dc_rev_o(dc_rev[i]),
      .dc_len_o(dc_len[i]),
      .de_val_o(de_val[i]),
      .de_len_o(de_len[i]),
      .ll_sym_o(ll_sym[i]),
      .d_sym_o (d_sym[i])
    );
  end

  // Dynamic lookups: read as the beat moves into E2; the RAM data hold while E2 stalls, since
  // no new read is issued until the pipeline moves.
  assign lk_re_o   = pipe_en_i && e1_valid_i && e1_dyn_i;
  assign lk_half_o = e1_thalf_i;
  assign lk_ll_o   = ll_sym;
  assign lk_d_o    = d_sym;
  assign lk_busy_o = e2_valid_q && e2_dyn_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else if (pipe_en_i) begin
      e2_valid_q <= e1_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_en_i && e1_valid_i) begin
      e2_ctl_q   <= e1_ctl_i;
      e2_hdr_q   <= e1_hdr_i;
      e2_eob_q   <= e1_eob_i;
      e2_align_q <= e1_align_i;
      e2_eos_q   <= e1_eos_i;
      e2_data_q  <= e1_data_i;
      e2_bits_q  <= e1_bits_i;
      e2_dyn_q   <= e1_dyn_i && !e1_ctl_i;
      for (int unsigned i = 0; i < N_TOK; i++) begin
        e2_sv_q[i]  <= (CNT_W'(i) < e1_count_i);
        e2_ism_q[i] <= e1_tok_i[i].is_match;
        if (CNT_W'(i) < e1_count_i) begin
          e2_lc_rev_q[i] <= lc_rev[i];
          e2_lc_len_q[i] <= lc_len[i];
          e2_le_val_q[i] <= le_val[i];
          e2_le_len_q[i] <= le_len[i];
          e2_dc_rev_q[i] <= dc_rev[i];
          e2_dc_len_q[i] <= dc_len[i];
          e2_de_val_q[i] <= de_val[i];
          e2_de_len_q[i] <= de_len[i];
        end else begin
          e2_lc_rev_q[i] <= '0;
          e2_lc_len_q[i] <= '0;
          e2_le_val_q[i] <= '0;
          e2_le_len_q[i] <= '0;
          e2_dc_rev_q[i] <= '0;
          e2_dc_len_q[i] <= '0;
          e2_de_val_q[i] <= '0;
          e2_de_len_q[i] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // E3: slot strings. Token: code | lext << lc_len | dcode << (lc_len + le_len) | dext << (...);
  // the shifts are at most 35 places. A dynamic beat takes its codes from the table entries (a
  // literal has no distance code). Control beat: 32 payload bits per slot.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N_TOK; i++) begin
      logic [MAX_CODE_LEN-1:0] lc;
      logic [MAX_CODE_LEN-1:0] dc;
      logic [      SLEN_W-1:0] p1;
      logic [      SLEN_W-1:0] p2;
      logic [      SLEN_W-1:0] p3;
      logic [      LEAF_W-1:0] s;
      logic [      LEAF_W-1:0] leaf;
      logic [      SLEN_W-1:0] leaf_len;
      lc = MAX_CODE_LEN'(e2_lc_rev_q[i]);
      dc = MAX_CODE_LEN'(e2_dc_rev_q[i]);
      p1 = SLEN_W'(e2_lc_len_q[i]);
      p2 = p1 + SLEN_W'(e2_le_len_q[i]);
      p3 = p2 + SLEN_W'(e2_dc_len_q[i]);
      if (e2_dyn_q) begin
        lc = '0;
        dc = '0;
        p1 = '0;
        if (e2_sv_q[i]) begin
          lc = lk_ll_i[i][MAX_CODE_LEN-1:0];
          p1 = SLEN_W'(lk_ll_i[i][ENT_W-1-:4]);
        end
        p2 = p1 + SLEN_W'(e2_le_len_q[i]);
        p3 = p2;
        if (e2_sv_q[i] && e2_ism_q[i]) begin
          dc = lk_d_i[i][MAX_CODE_LEN-1:0];
          p3 = p2 + SLEN_W'(lk_d_i[i][ENT_W-1-:4]);
        end
      end
      s = LEAF_W'(lc) | (LEAF_W'(e2_le_val_q[i]) << p1) | (LEAF_W'(dc) << p2) |
          (LEAF_W'(e2_de_val_q[i]) << p3);
      leaf = s;
      leaf_len = p3 + SLEN_W'(e2_de_len_q[i]);
      if ((i == 0) && e2_hdr_q) begin
        leaf = {s[LEAF_W-4:0], HDR_FIXED};
        leaf_len = leaf_len + SLEN_W'(3);
      end
      if (e2_ctl_q) begin
        leaf = '0;
        leaf_len = '0;
        if (32 * i < CTL_W) begin
          leaf = LEAF_W'(e2_data_q[32*i+:32]);
          if (32'(e2_bits_q) >= 32 * (i + 1)) begin
            leaf_len = SLEN_W'(32);
          end else if (32'(e2_bits_q) > 32 * i) begin
            leaf_len = SLEN_W'(32'(e2_bits_q) - 32 * i);
          end
        end
      end
      slot_val[i*LEAF_W+:LEAF_W] = leaf;
      slot_len[i] = VLEN_W'(leaf_len);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lv_valid_q[0] <= 1'b0;
    end else if (pipe_en_i) begin
      lv_valid_q[0] <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_en_i && e2_valid_q) begin
      lv_val_q[0]   <= slot_val;
      lv_len_q[0]   <= slot_len;
      lv_eob_q[0]   <= e2_eob_q && !e2_ctl_q;
      lv_align_q[0] <= e2_align_q;
      lv_eos_q[0]   <= e2_eos_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Merge tree
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 1; l <= LN; l++) begin : g_lvl
    localparam int unsigned EW = LEAF_W << (l - 1);  // input string width
    localparam int unsigned NE = N_TOK >> l;  // output strings
    localparam int unsigned SH_W = $clog2(EW + 1);  // shift amount: a length of at most EW
    logic [  V_W-1:0]             nx_val;
    logic [N_TOK-1:0][VLEN_W-1:0] nx_len;

    always_comb begin
      nx_val = '0;
      nx_len = '0;
      for (int unsigned i = 0; i < NE; i++) begin
        logic [2*EW-1:0] lo;
        logic [2*EW-1:0] hi;
        lo = (2 * EW)'(lv_val_q[l-1][2*i*EW+:EW]);
        hi = (2 * EW)'(lv_val_q[l-1][(2*i+1)*EW+:EW]);
        nx_val[i*2*EW+:2*EW] = lo | (hi << lv_len_q[l-1][2*i][SH_W-1:0]);
        nx_len[i] = lv_len_q[l-1][2*i] + lv_len_q[l-1][2*i+1];
      end
      // End-of-block: seven zero bits after the beat's last string.
      if ((l == LN) && lv_eob_q[l-1]) begin
        nx_len[0] = nx_len[0] + VLEN_W'(7);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lv_valid_q[l] <= 1'b0;
      end else if (pipe_en_i) begin
        lv_valid_q[l] <= lv_valid_q[l-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pipe_en_i && lv_valid_q[l-1]) begin
        lv_val_q[l]   <= nx_val;
        lv_len_q[l]   <= nx_len;
        lv_eob_q[l]   <= lv_eob_q[l-1];
        lv_align_q[l] <= lv_align_q[l-1];
        lv_eos_q[l]   <= lv_eos_q[l-1];
      end
    end
  end

  assign out_valid_o = lv_valid_q[LN];
  assign out_val_o   = lv_val_q[LN];
  assign out_len_o   = lv_len_q[LN][0];
  assign out_align_o = lv_align_q[LN];
  assign out_eos_o   = lv_eos_q[LN];
endmodule : amp_enc_pack
