// amp_htb_rank: writes the rank of every used symbol (its position in sort order within its
// alphabet) into the rank RAM, indexed by symbol. The tree takes up to two leaves per cycle, in
// sort order, with consecutive leaf indices: leaf g goes to bank g mod 2 (row g div 2), so each
// bank takes at most one write per cycle. A drain reads the leaves back in index order, one per
// cycle, and writes the rank RAM from a register (no RAM-to-RAM path); a leaf written in cycle t is
// read from t + 1 and written to the rank RAM in t + 3. start_i (a new request, buffer buf_i)
// clears the leaf index; busy_o is high while written leaves have not reached the rank RAM.
module amp_htb_rank
  import amp_pkg::*;
#(
  localparam int unsigned NBUF = 3,  // request buffers of the table builder (amp_htb)
  localparam int unsigned CNT_W = $clog2(HTB_SYMS + 1),
  localparam int unsigned ROWS = HTB_SYMS / 2,
  localparam int unsigned ROW_W = $clog2(ROWS),
  localparam int unsigned RK_AW = $clog2(NBUF * HTB_SYMS),
  localparam int unsigned ENT_W = HTB_IDX_W + CNT_W
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Request start
  input  logic                            start_i,
  input  logic [      1:0]                buf_i,
  // Leaves from the tree, slot 0 first
  input  logic [      1:0]                leaf_vld_i,
  input  logic [      1:0][HTB_IDX_W-1:0] leaf_sym_i,
  input  logic [      1:0][    CNT_W-1:0] leaf_rank_i,
  // Rank RAM write port
  output logic                            rk_we_o,
  output logic [RK_AW-1:0]                rk_addr_o,
  output logic [CNT_W-1:0]                rk_wdata_o,
  // Status
  output logic                            busy_o
);
  logic [          1:0]            buf_q;
  logic [    CNT_W-1:0]            wr_idx_q;  // leaves written to the banks
  logic [    CNT_W-1:0]            rd_idx_q;  // leaves read back
  logic                            rd_q;  // a bank read is in flight
  logic                            rd_bank_q;
  logic                            ent_v_q;  // a leaf read back waits in ent_q
  logic [    ENT_W-1:0]            ent_q;
  logic [    CNT_W-1:0]            g0;
  logic [    CNT_W-1:0]            g1;
  logic                            rd_issue;

  logic [          1:0]            bank_we;
  logic [          1:0][ROW_W-1:0] bank_waddr;
  logic [          1:0][ENT_W-1:0] bank_wdata;
  logic [          1:0][ENT_W-1:0] bank_rdata;
  logic [    ENT_W-1:0]            rd_ent;
  logic [HTB_IDX_W-1:0]            rd_sym;
  logic [    CNT_W-1:0]            rd_rank;

  assign g0 = wr_idx_q;
  assign g1 = wr_idx_q + CNT_W'(leaf_vld_i[0]);

  // Bank writes: slot 0 and slot 1 have consecutive indices when both are valid.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_we[b]    = 1'b0;
      bank_waddr[b] = '0;
      bank_wdata[b] = '0;
      if (leaf_vld_i[0] && (g0[0] == b[0])) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = ROW_W'(g0 >> 1);
        bank_wdata[b] = {leaf_sym_i[0], leaf_rank_i[0]};
      end else if (leaf_vld_i[1] && (g1[0] == b[0])) begin
        bank_we[b]    = 1'b1;
        bank_waddr[b] = ROW_W'(g1 >> 1);
        bank_wdata[b] = {leaf_sym_i[1], leaf_rank_i[1]};
      end
    end
  end

  assign rd_issue = (rd_idx_q != wr_idx_q);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    amp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ENT_W)
    ) u_bank (
      .clk_i     (clk_i),
      .we_i      (bank_we[b]),
      .waddr_i   (bank_waddr[b]),
      .wdata_i   (bank_wdata[b]),
      .re_i      (rd_issue && (rd_idx_q[0] == 1'(b))),
      .raddr_i   (ROW_W'(rd_idx_q >> 1)),
      .rdata_o   (bank_rdata[b]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_idx_q <= '0;
      rd_idx_q <= '0;
      rd_q     <= 1'b0;
      ent_v_q  <= 1'b0;
    end else if (start_i) begin
      wr_idx_q <= '0;
      rd_idx_q <= '0;
      rd_q     <= 1'b0;
      ent_v_q  <= 1'b0;
    end else begin
      wr_idx_q <= wr_idx_q + CNT_W'(leaf_vld_i[0]) + CNT_W'(leaf_vld_i[1]);
      rd_q     <= rd_issue;
      ent_v_q  <= rd_q;
      if (rd_issue) begin
        rd_idx_q <= rd_idx_q + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      buf_q <= buf_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_bank_q <= rd_idx_q[0];
    end
  end

  assign rd_ent = bank_rdata[rd_bank_q];

  always_ff @(posedge clk_i) begin
    if (rd_q) begin
      ent_q <= rd_ent;
    end
  end

  assign rd_sym  = ent_q[ENT_W-1-:HTB_IDX_W];
  assign rd_rank = ent_q[CNT_W-1:0];

  assign rk_we_o = ent_v_q;
  logic [RK_AW-1:0] rk_base;  // first address of the buffer
  assign rk_base = (buf_q == 2'd2) ? RK_AW'(2 * HTB_SYMS) :
      ((buf_q == 2'd1) ? RK_AW'(HTB_SYMS) : '0);
  assign rk_addr_o = RK_AW'(rd_sym) + rk_base;
  assign rk_wdata_o = rd_rank;
  assign busy_o = rd_issue | rd_q | ent_v_q;
endmodule : amp_htb_rank
