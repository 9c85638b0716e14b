// amp_htb_blc: code lengths per depth of one alphabet from its Huffman tree, length limit and
// canonical first codes. start_i with base_i (index of the alphabet's first internal node in the
// tree RAM) and m_i (used symbols). Level pass: the internal nodes are read from the root
// (base + m - 2) down to base, one per cycle; the nodes of one depth are a contiguous range, so a
// count of the nodes left in the depth and of the internal children seen gives every node's
// depth, and each node adds 2 - (internal children) leaves one depth below it. Then the length
// limit (ITU-T T.81, Annex K, Figure K.3), one step per cycle, and one loop over the lengths for
// cnt_gt[L] (leaves longer than L) and next_code[L]. Fewer than two used symbols: two leaves of
// length 1. done_o pulses when the outputs are valid; they hold until the next start_i.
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
  input  logic [       1:0]            rd_data_i,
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

  localparam int unsigned L_W = $clog2(LMAX + 1);

  typedef enum logic [2:0] {
    BL_IDLE,
    BL_LEVEL,
    BL_LIMIT,
    BL_BOUND,
    BL_DONE
  } bl_state_e;

  bl_state_e                         state_q;
  logic      [NODE_W-1:0]            rd_addr_q;
  logic      [ CNT_W-1:0]            rd_left_q;  // reads still to issue
  logic                              proc_q;  // read data of a node arrives this cycle
  logic      [ CNT_W-1:0]            proc_left_q;  // nodes still to process
  logic      [ LEV_W-1:0]            d_q;  // depth of the node processed
  logic      [ CNT_W-1:0]            rem_q;  // nodes left at depth d_q, this one included
  logic      [ CNT_W-1:0]            nxt_q;  // internal nodes found at depth d_q + 1
  logic      [  NLEV-1:0][CNT_W-1:0] bl_q;
  logic      [  NLEV-1:0][CNT_W-1:0] bl_d;
  logic      [ LEV_W-1:0]            i_q;  // level being emptied by the limit
  logic      [   L_W-1:0]            b_q;  // length loop index, 1 .. LMAX
  logic      [    LMAX:0]            code_q;
  logic      [ CNT_W-1:0]            acc_q;
  logic      [  LMAX-1:1][CNT_W-1:0] gt_q;
  logic      [    LMAX:1][ LMAX-1:0] nc_q;

  logic                              rd_issue;
  logic                              proc_last;
  logic      [  NLEV-1:0]            below;  // levels 1 .. i - 2 holding a leaf
  logic      [ LEV_W-1:0]            j_sel;
  logic      [    LMAX:0]            code_next;
  logic      [   L_W-1:0]            b_down;  // LMAX - b

  assign rd_issue  = (state_q == BL_LEVEL) && (rd_left_q != '0);
  assign rd_en_o   = rd_issue;
  assign rd_addr_o = rd_addr_q;
  assign proc_last = proc_q && (proc_left_q == CNT_W'(1));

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
  // Level counts
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    bl_d = bl_q;
    if (start_i) begin
      bl_d = '0;
      if (m_i < CNT_W'(2)) begin
        bl_d[1] = CNT_W'(2);
      end
    end else if (proc_q) begin
      for (int unsigned l = 1; l < NLEV; l++) begin
        if (LEV_W'(l) == d_q + LEV_W'(1)) begin
          bl_d[l] = bl_q[l] + CNT_W'(2) - CNT_W'(rd_data_i);
        end
      end
    end else if ((state_q == BL_LIMIT) && (i_q > LEV_W'(LMAX)) && (bl_q[i_q] != '0)) begin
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
    if (start_i || proc_q || (state_q == BL_LIMIT)) begin
      bl_q <= bl_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  assign code_next = (code_q + (LMAX + 1)'(bl_q[b_q-L_W'(1)])) << 1;
  assign b_down = L_W'(LMAX) - b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BL_IDLE;
      proc_q  <= 1'b0;
    end else begin
      proc_q <= rd_issue;
      unique case (state_q)
        BL_IDLE: begin
          if (start_i) begin
            state_q <= (m_i < CNT_W'(2)) ? BL_BOUND : BL_LEVEL;
          end
        end
        BL_LEVEL: begin
          if (proc_last) begin
            state_q <= BL_LIMIT;
          end
        end
        BL_LIMIT: begin
          if (i_q <= LEV_W'(LMAX)) begin
            state_q <= BL_BOUND;
          end
        end
        BL_BOUND: begin
          if (b_q == L_W'(LMAX)) begin
            state_q <= BL_DONE;
          end
        end
        BL_DONE: state_q <= BL_IDLE;
        default: state_q <= BL_IDLE;
      endcase
    end
  end

  // Level pass counters (datapath, loaded on start and advanced per node)
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rd_addr_q   <= base_i + NODE_W'(m_i) - NODE_W'(2);
      rd_left_q   <= m_i - CNT_W'(1);
      proc_left_q <= m_i - CNT_W'(1);
      d_q         <= '0;
      rem_q       <= CNT_W'(1);
      nxt_q       <= '0;
    end else begin
      if (rd_issue) begin
        rd_addr_q <= rd_addr_q - NODE_W'(1);
        rd_left_q <= rd_left_q - CNT_W'(1);
      end
      if (proc_q) begin
        proc_left_q <= proc_left_q - CNT_W'(1);
        if (rem_q == CNT_W'(1)) begin
          d_q   <= d_q + LEV_W'(1);
          rem_q <= nxt_q + CNT_W'(rd_data_i);
          nxt_q <= '0;
        end else begin
          rem_q <= rem_q - CNT_W'(1);
          nxt_q <= nxt_q + CNT_W'(rd_data_i);
        end
      end
    end
  end

  // Limit: start at the deepest level; move up once it is empty
  always_ff @(posedge clk_i) begin
    if (proc_last) begin
      // d_q + 1 is the depth of the deepest leaves after this last node
      i_q <= d_q + LEV_W'(1);
    end else if ((state_q == BL_LIMIT) && (bl_q[i_q] == '0)) begin
      i_q <= i_q - LEV_W'(1);
    end
  end

  // Length loop: next_code upwards, cnt_gt downwards
  always_ff @(posedge clk_i) begin
    if (state_q != BL_BOUND) begin
      b_q    <= L_W'(1);
      code_q <= '0;
      acc_q  <= '0;
    end else begin
      b_q       <= b_q + L_W'(1);
      code_q    <= code_next;
      nc_q[b_q] <= code_next[LMAX-1:0];
      if (b_q < L_W'(LMAX)) begin
        gt_q[b_down] <= acc_q + bl_q[b_down+L_W'(1)];
        acc_q        <= acc_q + bl_q[b_down+L_W'(1)];
      end
    end
  end

  assign done_o = (state_q == BL_DONE);
  assign gt_o   = gt_q;
  assign nc_o   = nc_q;
endmodule : amp_htb_blc
