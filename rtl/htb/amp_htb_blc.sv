// amp_htb_blc: code lengths per depth of one alphabet from its Huffman tree, length limit and
// canonical first codes. start_i with base_i (tree RAM address of the alphabet's first internal
// node) and m_i (used symbols). The tree RAM holds at node k the count CF(k) of internal children
// of the nodes made before k. The internal nodes of one depth are a contiguous range of creation
// indices, deeper nodes made earlier; counting from the root, the boundary after depth d + 1 is
// B(d+2) = m - 1 - CF(m - 1 - B(d+1)), B(0) = 0, B(1) = 1, so one RAM read per depth gives the
// internal nodes per depth I(d) = B(d+1) - B(d) and the leaves bl_count[d+1] = 2 I(d) - I(d+1)
// (two cycles per depth). Then the length limit (ITU-T T.81, Annex K, Figure K.3), one step per
// cycle, and a loop over the lengths, two per cycle, for cnt_gt[L] (leaves longer than L) and
// next_code[L].
// Fewer than two used symbols: two leaves of length 1. done_o pulses when the outputs are valid;
// they hold until the next start_i.
module amp_htb_blc #(
  parameter int unsigned NODE_W = 9,  // tree RAM address width
  parameter int unsigned CNT_W = 9,  // symbol counts
  parameter int unsigned LMAX = 15,  // length limit
  parameter int unsigned NLEV = 40,  // depths held (0 .. NLEV-1), above the deepest tree
  localparam int unsigned LEV_W = $clog2(NLEV)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // Start
  input  logic                         start_i,
  input  logic [NODE_W-1:0]            base_i,
  input  logic [ CNT_W-1:0]            m_i,
  // Tree RAM read port (data one cycle after rd_en_o)
  output logic                         rd_en_o,
  output logic [NODE_W-1:0]            rd_addr_o,
  input  logic [ CNT_W-1:0]            rd_data_i,
  // Result
  output logic                         done_o,
  output logic [  LMAX-1:1][CNT_W-1:0] gt_o,       // leaves longer than L
  output logic [    LMAX:1][ LMAX-1:0] nc_o        // first canonical code of length L
);
  // Parameter checks at elaboration
  if (LMAX < 2 || LMAX + 2 > NLEV) begin : g_param_check0
    $error("amp_htb_blc: need 2 <= LMAX and LMAX + 2 <= NLEV");
  end
  if (NODE_W < 1 || CNT_W < 2) begin : g_param_check1
    $error("amp_htb_blc: NODE_W and CNT_W too small");
  end

  localparam int unsigned L_W = $clog2(LMAX + 3);

  typedef enum logic [2:0] {
    BL_IDLE,
    BL_LEVEL,  // read the boundary of the next depth, or end the level pass
    BL_LDATA,  // its data
    BL_LIMIT,
    BL_BOUND,
    BL_DONE
  } bl_state_e;

  bl_state_e                         state_q;
  logic      [NODE_W-1:0]            base_q;
  logic      [ CNT_W-1:0]            nint_q;  // internal nodes, m - 1
  logic      [ CNT_W-1:0]            b_q;  // B(d+1): internal nodes at depths 0 .. d
  logic      [ CNT_W-1:0]            icur_q;  // I(d)
  logic      [NODE_W-1:0]            rd_idx_q;  // node of the next read, within the alphabet
  logic      [ LEV_W-1:0]            d_q;
  logic      [  NLEV-1:0][CNT_W-1:0] bl_q;
  logic      [  NLEV-1:0][CNT_W-1:0] bl_d;
  logic      [ LEV_W-1:0]            i_q;  // level being emptied by the limit
  logic      [   L_W-1:0]            l_q;  // length loop index, 1 .. LMAX
  logic      [    LMAX:0]            code_q;
  logic      [ CNT_W-1:0]            acc_q;
  logic      [  LMAX-1:1][CNT_W-1:0] gt_q;
  logic      [    LMAX:1][ LMAX-1:0] nc_q;

  logic                              lvl_last;  // every internal node is above depth d + 1
  logic      [ CNT_W-1:0]            b_next;
  logic      [ CNT_W-1:0]            i_next;
  logic                              lvl_upd;
  logic                              lim_step;
  logic      [  NLEV-1:0]            below;  // levels 1 .. i - 2 holding a leaf
  logic      [ LEV_W-1:0]            j_sel;
  logic      [    LMAX:0]            code1;  // next_code[l]
  logic      [    LMAX:0]            code2;  // next_code[l + 1]
  logic      [ CNT_W-1:0]            acc1;  // cnt_gt[LMAX - l]
  logic      [ CNT_W-1:0]            acc2;  // cnt_gt[LMAX - l - 1]
  logic      [   L_W-1:0]            l_down;  // LMAX - l

  assign lvl_last = (b_q == nint_q);
  assign rd_en_o = (state_q == BL_LEVEL) && !lvl_last;
  assign rd_addr_o = base_q + rd_idx_q;
  assign b_next = nint_q - rd_data_i;
  assign i_next = b_next - b_q;
  assign lvl_upd = (state_q == BL_LDATA) || ((state_q == BL_LEVEL) && lvl_last);
  assign lim_step = (state_q == BL_LIMIT) && (i_q > LEV_W'(LMAX)) && (bl_q[i_q] != '0);

  // ---------------------------------------------------------------------------------------------
  // Limit step: the deepest level below i - 1 with a leaf
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    below = '0;
    for (int unsigned l = 1; l < NLEV; l++) begin
      below[l] = (bl_q[l] != '0) && (LEV_W'(l) + LEV_W'(2) <= i_q);
    end
  end

  always_comb begin
    j_sel = '0;
    for (int unsigned l = 1; l < NLEV; l++) begin
      if (below[l]) begin
        j_sel = LEV_W'(l);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Leaves per depth
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    bl_d = bl_q;
    if (start_i) begin
      bl_d = '0;
      if (m_i < CNT_W'(2)) begin
        bl_d[1] = CNT_W'(2);
      end
    end else if (lvl_upd) begin
      // bl_count[d+1] = 2 I(d) - I(d+1); I(d+1) = 0 below the deepest internal nodes
      for (int unsigned l = 1; l < NLEV; l++) begin
        if (LEV_W'(l) == d_q + LEV_W'(1)) begin
          bl_d[l] = (icur_q << 1) - ((state_q == BL_LDATA) ? i_next : '0);
        end
      end
    end else if (lim_step) begin
      for (int unsigned l = 0; l < NLEV; l++) begin
        if (LEV_W'(l) == i_q) begin
          bl_d[l] = bl_q[l] - CNT_W'(2);
        end else if (LEV_W'(l) + LEV_W'(1) == i_q) begin
          bl_d[l] = bl_q[l] + CNT_W'(1) + ((LEV_W'(l) == j_sel + LEV_W'(1)) ? CNT_W'(2) : '0);
        end else if (LEV_W'(l) == j_sel + LEV_W'(1)) begin
          bl_d[l] = bl_q[l] + CNT_W'(2);
        end else if (LEV_W'(l) == j_sel) begin
          bl_d[l] = bl_q[l] - CNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || lvl_upd || lim_step) begin
      bl_q <= bl_d;
    end
  end

  // Level pass: B(1) = 1 (the root), I(0) = 1. The node read next is m - 1 - B(d+2), which is
  // CF(m - 1 - B(d+1)), the data just read; it is registered before it addresses the RAM.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_q   <= base_i;
      nint_q   <= m_i - CNT_W'(1);
      b_q      <= CNT_W'(1);
      icur_q   <= CNT_W'(1);
      rd_idx_q <= NODE_W'(m_i - CNT_W'(2));
      d_q      <= '0;
    end else if (state_q == BL_LDATA) begin
      b_q      <= b_next;
      icur_q   <= i_next;
      rd_idx_q <= NODE_W'(rd_data_i);
      d_q      <= d_q + LEV_W'(1);
    end
  end

  // Limit: start at the deepest level (d + 1 when the level pass ends); move up once it is empty
  always_ff @(posedge clk_i) begin
    if ((state_q == BL_LEVEL) && lvl_last) begin
      i_q <= d_q + LEV_W'(1);
    end else if ((state_q == BL_LIMIT) && (bl_q[i_q] == '0)) begin
      i_q <= i_q - LEV_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  assign code1  = (code_q + (LMAX + 1)'(bl_q[l_q-L_W'(1)])) << 1;
  assign code2  = (code1 + (LMAX + 1)'(bl_q[l_q])) << 1;
  assign acc1   = acc_q + bl_q[l_down+L_W'(1)];
  assign acc2   = acc1 + bl_q[l_down];
  assign l_down = L_W'(LMAX) - l_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BL_IDLE;
    end else begin
      unique case (state_q)
        BL_IDLE: begin
          if (start_i) begin
            state_q <= (m_i < CNT_W'(2)) ? BL_BOUND : BL_LEVEL;
          end
        end
        BL_LEVEL: state_q <= lvl_last ? BL_LIMIT : BL_LDATA;
        BL_LDATA: state_q <= BL_LEVEL;
        BL_LIMIT: begin
          if (i_q <= LEV_W'(LMAX)) begin
            state_q <= BL_BOUND;
          end
        end
        BL_BOUND: begin
          if (l_q + L_W'(1) >= L_W'(LMAX)) begin
            state_q <= BL_DONE;
          end
        end
        BL_DONE:  state_q <= BL_IDLE;
        default:  state_q <= BL_IDLE;
      endcase
    end
  end

  // Length loop, two lengths per cycle: next_code upwards (l, l + 1), cnt_gt downwards
  // (LMAX - l, LMAX - l - 1)
  always_ff @(posedge clk_i) begin
    if (state_q != BL_BOUND) begin
      l_q    <= L_W'(1);
      code_q <= '0;
      acc_q  <= '0;
    end else begin
      l_q       <= l_q + L_W'(2);
      code_q    <= code2;
      nc_q[l_q] <= code1[LMAX-1:0];
      if (l_q < L_W'(LMAX)) begin
        nc_q[l_q+L_W'(1)] <= code2[LMAX-1:0];
        gt_q[l_down]      <= acc1;
      end
      if (l_q + L_W'(1) < L_W'(LMAX)) begin
        gt_q[l_down-L_W'(1)] <= acc2;
      end
      acc_q <= acc2;
    end
  end

  assign done_o = (state_q == BL_DONE);
  assign gt_o   = gt_q;
  assign nc_o   = nc_q;
endmodule : amp_htb_blc
