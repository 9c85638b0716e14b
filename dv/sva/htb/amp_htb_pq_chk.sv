// amp_htb_pq_chk: checker of the table builder's sort and tree array, bound into every
// amp_htb_pq (passive). Written from the unit page (sorter and tree): the array is kept sorted in
// ascending order of the key {alphabet, weight}, its valid cells from cell 0 on; a cell's next
// state is a one-hot select of its sources: exactly one source for every cell loaded in a cycle,
// none for a cell that keeps its value. Cells arrive as the RTL packs them: {valid, alphabet,
// weight, internal-node flag, symbol}, cell 0 in the low bits.
module amp_htb_pq_chk #(
  parameter  int unsigned N      = 316,
  parameter  int unsigned NSRC   = 11,
  parameter  int unsigned WGT_W  = 24,
  parameter  int unsigned SYM_W  = 9,
  localparam int unsigned CELL_W = WGT_W + SYM_W + 3,
  localparam int unsigned KEY_W  = WGT_W + 1
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic [N-1:0][CELL_W-1:0] cell_i,    // the array's cells
  input logic [N-1:0][  NSRC-1:0] sel_i,     // source select of each cell
  input logic [N-1:0]             cell_en_i  // cell loaded in this cycle
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  logic sel_ok;  // every cell: one source when loaded, none otherwise
  logic order_ok;  // valid cells from cell 0, keys not decreasing

  always_comb begin
    sel_ok = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      if (cell_en_i[i] ? !$onehot(sel_i[i]) : (sel_i[i] != '0)) begin
        sel_ok = 1'b0;
      end
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned i = 1; i < N; i++) begin
      logic             vld_lo;
      logic             vld_hi;
      logic [KEY_W-1:0] key_lo;
      logic [KEY_W-1:0] key_hi;
      vld_lo = cell_i[i-1][CELL_W-1];
      vld_hi = cell_i[i][CELL_W-1];
      key_lo = cell_i[i-1][CELL_W-2-:KEY_W];
      key_hi = cell_i[i][CELL_W-2-:KEY_W];
      if ((vld_hi && !vld_lo) || (vld_hi && (key_hi < key_lo))) begin
        order_ok = 1'b0;
      end
    end
  end

  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) sel_ok);

  a_sorted :
  assert property (@(posedge clk_i) disable iff (chk_off) order_ok);
endmodule : amp_htb_pq_chk
