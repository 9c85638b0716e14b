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
// to the last alph_done_o. Each cell's next state is an AND-OR of its sources (insert slots,
// cells below, cells above, P) under one-hot selects formed from the compare vectors. Latency:
// inserted leaves are in the array in the next cycle; one merge per cycle, its outputs in the
// cycle of the merge. No handshake: inserts are taken only while busy_o is low.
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
  // Sources of a cell's next state: the insert slots, the cells 1 .. NINS below (insert), the
  // cells 1 and 2 above (merge) and P.
  localparam int unsigned SRC_SLOT = 0;
  localparam int unsigned SRC_DOWN = NINS;
  localparam int unsigned SRC_UP1 = 2 * NINS;
  localparam int unsigned SRC_UP2 = 2 * NINS + 1;
  localparam int unsigned SRC_P = 2 * NINS + 2;
  localparam int unsigned NSRC = 2 * NINS + 3;

  typedef struct packed {
    logic             valid;
    logic             alph;
    logic [WGT_W-1:0] wgt;
    logic             isint;  // internal node
    logic [SYM_W-1:0] sym;
  } cell_t;

  localparam int unsigned CELL_W = $bits(cell_t);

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
  logic [N-1:0][NSRC-1:0] sel;  // one-hot source of each loaded cell
  cell_t [N-1:0][NSRC-1:0] src;
  logic [N-1:0] cell_en;  // cell loaded in this cycle
  logic op_ins;
  logic op_shift;
  logic op_pop2;
  logic op_move;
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

  for (genvar k = 0; k < NINS; k++) begin : g_ins_cell
    assign ins_cell[k] = '{
            valid: ins_valid_i[k],
            alph: ins_alph_i[k],
            wgt: ins_wgt_i[k],
            isint: 1'b0,
            sym: ins_sym_i[k]
        };
  end
  assign p_cell   = '{valid: 1'b1, alph: alph_q, wgt: p_wgt_q, isint: 1'b1, sym: '0};

  // ---------------------------------------------------------------------------------------------
  // Source selects: one-hot per cell, formed from the compare vectors
  // ---------------------------------------------------------------------------------------------
  // Each compare vector g[j] is a thermometer over the cells (the array is sorted and its empty
  // cells follow the valid ones), and g[j+1] lies within g[j] (the slots are sorted). An insert
  // is therefore a merge of two sorted lists: old cell c moves up by t(c), the number of slots
  // with g[j][c] set, and slot j lands j cells past the first cell larger than it. These places
  // are distinct and cover the array, so every cell has exactly one source and the next state is
  // an AND-OR of the sources, not a priority chain. A source beyond the array is the empty cell.
  assign op_ins   = (op == OP_INS);
  assign op_shift = (op == OP_SHIFT);
  assign op_pop2  = (op == OP_POP2);
  // Shift and pop both load every cell; take_p only steers the selects, not the enables.
  assign op_move  = ~clear_i & ((state_q == PQ_DROP) | merging);

  for (genvar i = 0; i < N; i++) begin : g_sel
    for (genvar j = 0; j < NINS; j++) begin : g_slot
      // Slot j lands in cell i when cell i - j is the first cell larger than it.
      if (i < j) begin : g_none
        assign sel[i][SRC_SLOT+j] = 1'b0;
      end else if (i == j) begin : g_base
        assign sel[i][SRC_SLOT+j] = op_ins & g[j][0];
      end else begin : g_mid
        assign sel[i][SRC_SLOT+j] = op_ins & g[j][i-j] & ~g[j][i-j-1];
      end
    end
    for (genvar t = 1; t <= NINS; t++) begin : g_down
      // Cell i - t moves up by t when exactly t slots go before it.
      if (i < t) begin : g_none
        assign sel[i][SRC_DOWN+t-1] = 1'b0;
      end else if (t == NINS) begin : g_all
        assign sel[i][SRC_DOWN+t-1] = op_ins & g[t-1][i-t];
      end else begin : g_some
        assign sel[i][SRC_DOWN+t-1] = op_ins & g[t-1][i-t] & ~g[t][i-t];
      end
    end
    // Merge: cells 0 and 1 leave, or cell 0 and P; P, when not taken, lands after every cell
    // that is not larger than it (gt compares with P here; gt[N] and gt[N+1] are set).
    assign sel[i][SRC_UP1] = op_shift | (op_pop2 & p_valid_q & gt[i+1]);
    assign sel[i][SRC_UP2] = op_pop2 & ~(p_valid_q & gt[i+2]);
    assign sel[i][SRC_P] = op_pop2 & p_valid_q & gt[i+2] & ~gt[i+1];
    // A cell not larger than slot 0 keeps its place in an insert.
    assign cell_en[i] = (op_ins & g[0][i]) | op_move;
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: AND-OR of the sources
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < N; i++) begin : g_src
    for (genvar j = 0; j < NINS; j++) begin : g_slot
      assign src[i][SRC_SLOT+j] = ins_cell[j];
    end
    for (genvar t = 1; t <= NINS; t++) begin : g_down
      if (i < t) begin : g_none
        assign src[i][SRC_DOWN+t-1] = '0;
      end else begin : g_cell
        assign src[i][SRC_DOWN+t-1] = cell_q[i-t];
      end
    end
    if (i + 1 < N) begin : g_up1
      assign src[i][SRC_UP1] = cell_q[i+1];
    end else begin : g_up1_none
      assign src[i][SRC_UP1] = '0;
    end
    if (i + 2 < N) begin : g_up2
      assign src[i][SRC_UP2] = cell_q[i+2];
    end else begin : g_up2_none
      assign src[i][SRC_UP2] = '0;
    end
    assign src[i][SRC_P] = p_cell;
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      cell_d[i] = '0;
      for (int unsigned k = 0; k < NSRC; k++) begin
        cell_d[i] = cell_d[i] | ({CELL_W{sel[i][k]}} & src[i][k]);
      end
    end
  end

  // Valid bits are control state (reset); the rest is data loaded with the array operation.
  for (genvar i = 0; i < N; i++) begin : g_cell
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cell_q[i].valid <= 1'b0;
      end else if (clear_i) begin
        cell_q[i].valid <= 1'b0;
      end else if (cell_en[i]) begin
        cell_q[i].valid <= cell_d[i].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cell_en[i]) begin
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
