// amp_htb_pq: insertion sorter and two-queue Huffman tree in one array of N cells, kept in
// ascending order of the key {alphabet, weight}. Insert: up to NINS leaves per cycle (valid slots
// from 0, in key order), each placed after every element of equal key; leaves enter in ascending
// symbol order, so ties keep symbol order. Build (after the inserts): one merge per cycle for
// alphabet 0 (m0_i leaves), then alphabet 1 (m1_i); of cells 0, 1 and the newest internal node P
// the two smallest form a new node (P only when strictly smaller); P, when not taken, is inserted
// into the array in the same cycle. An alphabet of fewer than two leaves has no merge; its leaf, if
// any, is dropped in one cycle. Outputs per merge: the leaves taken (in sort order, with their rank
// within the alphabet) and one tree RAM write: at node k of an alphabet, the internal children of
// its nodes 0 .. k-1. alph_done_o pulses when an alphabet is finished; busy_o is high from build_i
// to the last alph_done_o.
module amp_htb_pq #(
  parameter  int unsigned N      = 316,
  parameter  int unsigned NINS   = 4,              // leaves inserted per cycle
  parameter  int unsigned WGT_W  = 24,
  parameter  int unsigned SYM_W  = 9,
  localparam int unsigned CNT_W  = $clog2(N + 1),
  localparam int unsigned NODE_W = $clog2(N)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // Control
  input  logic                         clear_i,        // empty the array
  input  logic [  NINS-1:0]            ins_valid_i,    // insert leaves, valid slots from 0
  input  logic [  NINS-1:0]            ins_alph_i,
  input  logic [  NINS-1:0][WGT_W-1:0] ins_wgt_i,
  input  logic [  NINS-1:0][SYM_W-1:0] ins_sym_i,
  input  logic                         build_i,        // start the merges
  input  logic [ CNT_W-1:0]            m0_i,           // leaves of alphabet 0, held while busy
  input  logic [ CNT_W-1:0]            m1_i,           // leaves of alphabet 1, held while busy
  output logic                         busy_o,
  // Leaves taken by a merge, slot 0 before slot 1 in sort order
  output logic [       1:0]            leaf_vld_o,
  output logic [       1:0][SYM_W-1:0] leaf_sym_o,
  output logic [       1:0][CNT_W-1:0] leaf_rank_o,
  // Tree RAM write: internal children of the alphabet's nodes before node_addr_o (node index
  // within the alphabet node_alph_o)
  output logic                         node_we_o,
  output logic                         node_alph_o,
  output logic [NODE_W-1:0]            node_addr_o,
  output logic [ CNT_W-1:0]            node_cf_o,
  // Alphabet finished
  output logic                         alph_done_o,
  output logic                         alph_done_id_o
);
  // Parameter checks at elaboration
  if (N < 3) begin : g_param_check0
    $error("amp_htb_pq: N must be at least 3");
  end
  if (NINS < 1 || NINS > 4) begin : g_param_check2
    $error("amp_htb_pq: NINS must be 1 to 4");
  end
  if (WGT_W < 2) begin : g_param_check1
    $error("amp_htb_pq: WGT_W must be at least 2");
  end

  localparam int unsigned KEY_W = WGT_W + 1;

  typedef struct packed {
    logic             valid;
    logic             alph;
    logic [WGT_W-1:0] wgt;
    logic             isint;  // internal node
    logic [SYM_W-1:0] sym;
  } cell_t;

  typedef enum logic [1:0] {
    PQ_IDLE,
    PQ_START,  // decide how the current alphabet is built
    PQ_MERGE,
    PQ_DROP    // drop the single leaf of a one-leaf alphabet
  } pq_state_e;

  typedef enum logic [2:0] {
    OP_HOLD,
    OP_CLEAR,
    OP_INS,    // insert the input leaf
    OP_SHIFT,  // take cell 0
    OP_POP2    // take cells 0 and 1, insert P when it is valid
  } op_e;

  pq_state_e state_q;
  logic alph_q;  // alphabet being built
  logic [CNT_W-1:0] left_q;  // merges left in the alphabet
  logic [CNT_W-1:0] rank_q;  // leaves of the alphabet taken so far
  logic [NODE_W-1:0] node_q;  // next internal node index within the alphabet
  logic p_valid_q;
  logic [WGT_W-1:0] p_wgt_q;

  cell_t [N-1:0] cell_q;  // packed: a flop array read in parallel, never a memory
  cell_t [N-1:0] cell_d;
  logic [N+1:0] gt;  // cell i has a larger key than the compared key (or is empty)
  logic [KEY_W-1:0] cmp_key;
  op_e op;

  logic merging;
  logic last_merge;
  logic [KEY_W-1:0] key_p;
  logic [KEY_W-1:0] key_h0;
  logic [KEY_W-1:0] key_h1;
  logic take_p0;  // P is the smaller of the two taken (P < cell 0)
  logic take_p1;  // cell 0 and P (cell 0 <= P < cell 1)
  logic take_p;
  logic [WGT_W-1:0] sum_p0;
  logic [WGT_W-1:0] sum_h;
  logic [WGT_W-1:0] sum;
  logic [1:0] n_int;
  logic [CNT_W-1:0] cf_q;  // internal children of the alphabet's nodes so far
  logic [CNT_W-1:0] m_cur;
  logic leaf0;
  logic leaf1;
  cell_t ins_cell[NINS];
  // g[j][i]: cell i has a larger key than insert slot j (or is empty); g[0] is also the compare
  // with P in a merge
  logic [NINS-1:0][N-1:0] g;
  cell_t p_cell;
  cell_t empty_cell;

  assign merging = (state_q == PQ_MERGE);
  assign last_merge = (left_q == CNT_W'(1));
  assign m_cur = alph_q ? m1_i : m0_i;

  // ---------------------------------------------------------------------------------------------
  // Merge decision: heads of the array and P
  // ---------------------------------------------------------------------------------------------
  assign key_p = {alph_q, p_wgt_q};
  assign key_h0 = {cell_q[0].alph, cell_q[0].wgt};
  assign key_h1 = {cell_q[1].alph, cell_q[1].wgt};
  assign take_p0 = p_valid_q & (~cell_q[0].valid | (key_p < key_h0));
  assign take_p1 = p_valid_q & ~take_p0 & (~cell_q[1].valid | (key_p < key_h1));
  assign take_p = take_p0 | take_p1;

  // Both candidate sums in parallel with the compares.
  assign sum_p0 = p_wgt_q + cell_q[0].wgt;
  assign sum_h = cell_q[0].wgt + cell_q[1].wgt;
  assign sum = take_p ? sum_p0 : sum_h;

  always_comb begin
    if (take_p) begin
      n_int = 2'd1 + {1'b0, cell_q[0].isint};
    end else begin
      n_int = {1'b0, cell_q[0].isint} + {1'b0, cell_q[1].isint};
    end
  end

  assign leaf0 = merging & ~cell_q[0].isint;
  assign leaf1 = merging & ~take_p & ~cell_q[1].isint;

  // ---------------------------------------------------------------------------------------------
  // Array operation of the cycle
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    op = OP_HOLD;
    if (clear_i) begin
      op = OP_CLEAR;
    end else if (ins_valid_i[0] && (state_q == PQ_IDLE)) begin
      op = OP_INS;
    end else if (state_q == PQ_DROP) begin
      op = OP_SHIFT;
    end else if (merging) begin
      op = take_p ? OP_SHIFT : OP_POP2;
    end
  end

  assign cmp_key = merging ? key_p : {ins_alph_i[0], ins_wgt_i[0]};


  always_comb begin
    gt = '1;
    for (int unsigned i = 0; i < N; i++) begin
      gt[i] = ~cell_q[i].valid | ({cell_q[i].alph, cell_q[i].wgt} > cmp_key);
    end
  end

  // An empty slot is an empty cell placed behind the last valid cell.
  always_comb begin
    g[0] = gt[N-1:0];
    for (int unsigned j = 1; j < NINS; j++) begin
      for (int unsigned i = 0; i < N; i++) begin
        g[j][i] = ~cell_q[i].valid |
            (ins_valid_i[j] & ({cell_q[i].alph, cell_q[i].wgt} > {ins_alph_i[j], ins_wgt_i[j]}));
      end
    end
  end

  // g[j] at any index: below the array no cell is larger, above it every one is
  function automatic logic g_at(input logic [NINS-1:0][N-1:0] gv, input int j, input int idx);
    if (j >= int'(NINS) || idx < 0) begin
      g_at = 1'b0;
    end else if (idx >= int'(N)) begin
      g_at = 1'b1;
    end else begin
      g_at = gv[j][idx];
    end
  endfunction

  for (genvar k = 0; k < NINS; k++) begin : g_ins_cell
    assign ins_cell[k] = '{
            valid: ins_valid_i[k],
            alph: ins_alph_i[k],
            wgt: ins_wgt_i[k],
            isint: 1'b0,
            sym: ins_sym_i[k]
        };
  end
  assign p_cell = '{valid: 1'b1, alph: alph_q, wgt: p_wgt_q, isint: 1'b1, sym: '0};
  assign empty_cell = '{valid: 1'b0, alph: 1'b0, wgt: '0, isint: 1'b0, sym: '0};

  always_comb begin
    logic found;  // the source of a cell in an insert
    found = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      cell_t up1;  // cell i+1
      cell_t up2;  // cell i+2
      up1 = (i + 1 < N) ? cell_q[(i+1)%N] : empty_cell;
      up2 = (i + 2 < N) ? cell_q[(i+2)%N] : empty_cell;
      cell_d[i] = cell_q[i];
      unique case (op)
        OP_CLEAR: cell_d[i].valid = 1'b0;
        OP_INS: begin
          // Slot j goes one cell past j cells after the first cell larger than it; an old
          // cell with t slots before it moves up by t. Exactly one source matches.
          found = 1'b0;
          if (gt[i]) begin
            for (int t = 1; t <= int'(NINS); t++) begin
              if (!found && g_at(g, t - 1, int'(i) - t + 1) && !g_at(g, t - 1, int'(i) - t)) begin
                cell_d[i] = ins_cell[(t-1)%NINS];
                found     = 1'b1;
              end
              if (!found && (int'(i) - t >= 0) && g_at(
                      g, t - 1, int'(i) - t
                  ) && !g_at(
                      g, t, int'(i) - t
                  )) begin
                cell_d[i] = cell_q[(int'(i)-t+int'(N))%N];
                found     = 1'b1;
              end
            end
          end
        end
        OP_SHIFT: cell_d[i] = up1;
        OP_POP2: begin
          if (!p_valid_q || !gt[i+2]) begin
            cell_d[i] = up2;
          end else if (!gt[i+1]) begin
            cell_d[i] = p_cell;
          end else begin
            cell_d[i] = up1;
          end
        end
        default:  cell_d[i] = cell_q[i];
      endcase
    end
  end

  // Valid bits are control state (reset); the rest is data loaded with the array operation.
  for (genvar i = 0; i < N; i++) begin : g_cell
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cell_q[i].valid <= 1'b0;
      end else if (op != OP_HOLD) begin
        cell_q[i].valid <= cell_d[i].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (op != OP_HOLD) begin
        cell_q[i].alph  <= cell_d[i].alph;
        cell_q[i].wgt   <= cell_d[i].wgt;
        cell_q[i].isint <= cell_d[i].isint;
        cell_q[i].sym   <= cell_d[i].sym;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Build sequence
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= PQ_IDLE;
      alph_q    <= 1'b0;
      left_q    <= '0;
      rank_q    <= '0;
      node_q    <= '0;
      p_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        PQ_IDLE: begin
          if (build_i) begin
            state_q   <= PQ_START;
            alph_q    <= 1'b0;
            node_q    <= '0;
            p_valid_q <= 1'b0;
          end
        end
        PQ_START: begin
          node_q <= '0;
          rank_q <= '0;
          cf_q   <= '0;
          if (m_cur >= CNT_W'(2)) begin
            state_q <= PQ_MERGE;
            left_q  <= m_cur - CNT_W'(1);
          end else if (m_cur == CNT_W'(1)) begin
            state_q <= PQ_DROP;
          end else begin
            state_q <= alph_q ? PQ_IDLE : PQ_START;
            alph_q  <= 1'b1;
          end
        end
        PQ_MERGE: begin
          left_q    <= left_q - CNT_W'(1);
          node_q    <= node_q + NODE_W'(1);
          rank_q    <= rank_q + CNT_W'(leaf0) + CNT_W'(leaf1);
          cf_q      <= cf_q + CNT_W'(n_int);
          p_valid_q <= ~last_merge;
          if (last_merge) begin
            state_q <= alph_q ? PQ_IDLE : PQ_START;
            alph_q  <= 1'b1;
          end
        end
        PQ_DROP: begin
          state_q <= alph_q ? PQ_IDLE : PQ_START;
          alph_q  <= 1'b1;
        end
        default: state_q <= PQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (merging) begin
      p_wgt_q <= sum;
    end
  end

  assign busy_o = (state_q != PQ_IDLE);

  assign alph_done_o = ((state_q == PQ_START) && (m_cur == '0)) || (merging && last_merge) ||
      (state_q == PQ_DROP);
  assign alph_done_id_o = alph_q;

  assign leaf_vld_o = {leaf1, leaf0};
  assign leaf_sym_o[0] = cell_q[0].sym;
  assign leaf_sym_o[1] = cell_q[1].sym;
  assign leaf_rank_o[0] = rank_q;
  assign leaf_rank_o[1] = rank_q + CNT_W'(leaf0);

  assign node_we_o = merging;
  assign node_addr_o = node_q;
  assign node_alph_o = alph_q;
  assign node_cf_o = cf_q;
endmodule : amp_htb_pq
