// amp_ilane_lut: lookup tables of the inflate lane. First level literal/length (2^LL1_BITS
// entries in two halves of LL1_HALF, NCAND RAM copies) and distance (2^D1_BITS entries, NDCAND
// copies), each copy read at its own address in every cycle; second level (one entry per long
// code, LL2_DEPTH and D2_DEPTH) per table, one read port. Loop tables in flops, one per
// first-level table (kind and bits of each entry, tll_t and td_t), with NLOFS and NDOFS
// combinational read ports for the symbol loop. Two write ports, first level and second level:
// a first-level write goes to all copies of its table and to its loop table in the same cycle,
// to both halves of the literal/length table when w1_pair_i is set.
// Latency: writes are registered at the inputs and take effect one cycle after they are
// presented (the build's done pulse follows its last write by one cycle, and the decoder reads
// the tables from the cycle after it); RAM read data one cycle after re_i (held until the next
// read); loop-table reads in the same cycle. No handshake.
module amp_ilane_lut
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Build writes: first level (all copies) and second level
  input  logic                                  w1_we_i,
  input  logic                                  w1_dist_i,
  input  logic     [LL1_BITS-1:0]               w1_addr_i,
  input  logic                                  w1_pair_i,
  input  lut_ent_t                              w1_data_i,
  input  logic                                  w2_we_i,
  input  logic                                  w2_dist_i,
  input  logic     [   L2_AW-1:0]               w2_addr_i,
  input  lut_ent_t                              w2_data_i,
  // First-level reads, one per copy
  input  logic                                  re_i,
  input  logic     [   NCAND-1:0][LL1_BITS-1:0] ll1_addr_i,
  input  logic     [  NDCAND-1:0][ D1_BITS-1:0] d1_addr_i,
  output lut_ent_t [   NCAND-1:0]               ll1_ent_o,
  output lut_ent_t [  NDCAND-1:0]               d1_ent_o,
  // Loop-table reads (combinational), one port per window offset of the symbol loop
  input  logic     [   NLOFS-1:0][LL1_BITS-1:0] tll_addr_i,
  input  logic     [   NDOFS-1:0][ D1_BITS-1:0] td_addr_i,
  output tll_t     [   NLOFS-1:0]               tll_o,
  output td_t      [   NDOFS-1:0]               td_o,
  // Second-level reads
  input  logic                                  l2_re_i,
  input  logic     [   L2_AW-1:0]               ll2_addr_i,
  input  logic     [   D2_AW-1:0]               d2_addr_i,
  output lut_ent_t                              ll2_ent_o,
  output lut_ent_t                              d2_ent_o
);
  localparam int unsigned HALF_W = LL1_BITS - 1;

  tll_t                    tll_lo_q  [  LL1_HALF];
  tll_t                    tll_hi_q  [  LL1_HALF];
  td_t                     td_q      [2**D1_BITS];
  tll_t                    tll_w;
  td_t                     td_w;
  logic                    we_lo;
  logic                    we_hi;
  logic     [  HALF_W-1:0] w1_row;
  // Writes, registered at the inputs: the build's entry logic ends at these flops and does not
  // reach through the address decode of every entry.
  logic                    w1_we_q;
  logic                    w1_dist_q;
  logic     [LL1_BITS-1:0] w1_addr_q;
  logic                    w1_pair_q;
  lut_ent_t                w1_data_q;
  logic                    w2_we_q;
  logic                    w2_dist_q;
  logic     [   L2_AW-1:0] w2_addr_q;
  lut_ent_t                w2_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w1_we_q <= 1'b0;
      w2_we_q <= 1'b0;
    end else begin
      w1_we_q <= w1_we_i;
      w2_we_q <= w2_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w1_we_i) begin
      w1_dist_q <= w1_dist_i;
      w1_addr_q <= w1_addr_i;
      w1_pair_q <= w1_pair_i;
      w1_data_q <= w1_data_i;
    end
    if (w2_we_i) begin
      w2_dist_q <= w2_dist_i;
      w2_addr_q <= w2_addr_i;
      w2_data_q <= w2_data_i;
    end
  end

  // A write goes to the half its index selects, or to both halves (same row) with w1_pair_q.
  assign w1_row = w1_addr_q[HALF_W-1:0];
  assign we_lo  = w1_we_q & ~w1_dist_q & (w1_pair_q | ~w1_addr_q[HALF_W]);
  assign we_hi  = w1_we_q & ~w1_dist_q & (w1_pair_q | w1_addr_q[HALF_W]);

  for (genvar c = 0; c < NCAND; c++) begin : g_cand
    lut_ent_t ent_lo;
    lut_ent_t ent_hi;
    logic     sel_q;

    amp_ram_1r1w #(
      .DEPTH(LL1_HALF),
      .WIDTH(ENT_W)
    ) u_ll1_lo (
      .clk_i     (clk_i),
      .we_i      (we_lo),
      .waddr_i   (w1_row),
      .wdata_i   (w1_data_q),
      .re_i      (re_i),
      .raddr_i   (ll1_addr_i[c][HALF_W-1:0]),
      .rdata_o   (ent_lo),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );

    amp_ram_1r1w #(
      .DEPTH(LL1_HALF),
      .WIDTH(ENT_W)
    ) u_ll1_hi (
      .clk_i     (clk_i),
      .we_i      (we_hi),
      .waddr_i   (w1_row),
      .wdata_i   (w1_data_q),
      .re_i      (re_i),
      .raddr_i   (ll1_addr_i[c][HALF_W-1:0]),
      .rdata_o   (ent_hi),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );

    // The half of the read, registered with the read like the RAM outputs.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        sel_q <= ll1_addr_i[c][HALF_W];
      end
    end

    assign ll1_ent_o[c] = sel_q ? ent_hi : ent_lo;
  end

  for (genvar c = 0; c < NDCAND; c++) begin : g_dcand
    amp_ram_1r1w #(
      .DEPTH(2 ** D1_BITS),
      .WIDTH(ENT_W)
    ) u_d1 (
      .clk_i     (clk_i),
      .we_i      (w1_we_q && w1_dist_q),
      .waddr_i   (w1_addr_q[D1_BITS-1:0]),
      .wdata_i   (w1_data_q),
      .re_i      (re_i),
      .raddr_i   (d1_addr_i[c]),
      .rdata_o   (d1_ent_o[c]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  // Loop-table entries of a first-level write: the bits a step consumes with the entry; 0 for
  // a pattern with no code (so that the loop tells it from a link entry).
  always_comb begin
    tll_w.t = w1_data_q.cl + ((w1_data_q.kind == ENT_LEN) ? 5'(w1_data_q.xb) : 5'd0);
    if (w1_data_q.kind == ENT_BAD) begin
      tll_w.t = '0;
    end
    case (w1_data_q.kind)
      ENT_LIT: tll_w.k = TK_LIT;
      ENT_LEN: tll_w.k = TK_LEN;
      ENT_EOB: tll_w.k = TK_EOB;
      default: tll_w.k = TK_SLOW;
    endcase
    td_w.ok = (w1_data_q.kind == ENT_DIST);
    td_w.t  = (w1_data_q.kind == ENT_BAD) ? 5'd0 : 5'(w1_data_q.cl) + 5'(w1_data_q.xb);
  end

  always_ff @(posedge clk_i) begin
    if (we_lo) begin
      tll_lo_q[w1_row] <= tll_w;
    end
    if (we_hi) begin
      tll_hi_q[w1_row] <= tll_w;
    end
    if (w1_we_q && w1_dist_q) begin
      td_q[w1_addr_q[D1_BITS-1:0]] <= td_w;
    end
  end

  for (genvar p = 0; p < NLOFS; p++) begin : g_tll_rd
    assign tll_o[p] = tll_addr_i[p][HALF_W] ? tll_hi_q[tll_addr_i[p][HALF_W-1:0]] :
        tll_lo_q[tll_addr_i[p][HALF_W-1:0]];
  end

  for (genvar p = 0; p < NDOFS; p++) begin : g_td_rd
    assign td_o[p] = td_q[td_addr_i[p]];
  end

  amp_ram_1r1w #(
    .DEPTH(LL2_DEPTH),
    .WIDTH(ENT_W)
  ) u_ll2 (
    .clk_i     (clk_i),
    .we_i      (w2_we_q && !w2_dist_q),
    .waddr_i   (w2_addr_q),
    .wdata_i   (w2_data_q),
    .re_i      (l2_re_i),
    .raddr_i   (ll2_addr_i),
    .rdata_o   (ll2_ent_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  amp_ram_1r1w #(
    .DEPTH(D2_DEPTH),
    .WIDTH(ENT_W)
  ) u_d2 (
    .clk_i     (clk_i),
    .we_i      (w2_we_q && w2_dist_q),
    .waddr_i   (w2_addr_q[D2_AW-1:0]),
    .wdata_i   (w2_data_q),
    .re_i      (l2_re_i),
    .raddr_i   (d2_addr_i),
    .rdata_o   (d2_ent_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );
endmodule : amp_ilane_lut
