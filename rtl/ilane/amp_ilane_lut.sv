// amp_ilane_lut: lookup-table RAMs of the inflate lane. First level literal/length (2^LL1_BITS
// entries, NCAND copies) and distance (2^D1_BITS entries, NDCAND copies), each copy read at its
// prefetch offset in every cycle; second level (one entry per long code, LL2_DEPTH and D2_DEPTH)
// per table, one read port. Two write ports, first level and second level: a first-level write
// goes to all copies of its table in the same cycle.
// Latency: read data one cycle after re_i (held until the next read); a read of an entry written
// in the same cycle returns the old entry. No handshake.
module amp_ilane_lut
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                                  clk_i,
  // Build writes: first level (all copies) and second level
  input  logic                                  w1_we_i,
  input  logic                                  w1_dist_i,
  input  logic     [LL1_BITS-1:0]               w1_addr_i,
  input  lut_ent_t                              w1_data_i,
  input  logic                                  w2_we_i,
  input  logic                                  w2_dist_i,
  input  logic     [   L2_AW-1:0]               w2_addr_i,
  input  lut_ent_t                              w2_data_i,
  // First-level reads, one per candidate
  input  logic                                  re_i,
  input  logic     [   NCAND-1:0][LL1_BITS-1:0] ll1_addr_i,
  input  logic     [  NDCAND-1:0][ D1_BITS-1:0] d1_addr_i,
  output lut_ent_t [   NCAND-1:0]               ll1_ent_o,
  output lut_ent_t [  NDCAND-1:0]               d1_ent_o,
  // Second-level reads
  input  logic                                  l2_re_i,
  input  logic     [   L2_AW-1:0]               ll2_addr_i,
  input  logic     [   L2_AW-1:0]               d2_addr_i,
  output lut_ent_t                              ll2_ent_o,
  output lut_ent_t                              d2_ent_o
);
  for (genvar c = 0; c < NCAND; c++) begin : g_cand
    amp_ram_1r1w #(
      .DEPTH(2 ** LL1_BITS),
      .WIDTH(ENT_W)
    ) u_ll1 (
      .clk_i     (clk_i),
      .we_i      (w1_we_i && !w1_dist_i),
      .waddr_i   (w1_addr_i),
      .wdata_i   (w1_data_i),
      .re_i      (re_i),
      .raddr_i   (ll1_addr_i[c]),
      .rdata_o   (ll1_ent_o[c]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );

  end

  for (genvar c = 0; c < NDCAND; c++) begin : g_dcand
    amp_ram_1r1w #(
      .DEPTH(2 ** D1_BITS),
      .WIDTH(ENT_W)
    ) u_d1 (
      .clk_i     (clk_i),
      .we_i      (w1_we_i && w1_dist_i),
      .waddr_i   (w1_addr_i[D1_BITS-1:0]),
      .wdata_i   (w1_data_i),
      .re_i      (re_i),
      .raddr_i   (d1_addr_i[c]),
      .rdata_o   (d1_ent_o[c]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  amp_ram_1r1w #(
    .DEPTH(LL2_DEPTH),
    .WIDTH(ENT_W)
  ) u_ll2 (
    .clk_i     (clk_i),
    .we_i      (w2_we_i && !w2_dist_i),
    .waddr_i   (w2_addr_i),
    .wdata_i   (w2_data_i),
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
    .we_i      (w2_we_i && w2_dist_i),
    .waddr_i   (w2_addr_i[$clog2(D2_DEPTH)-1:0]),
    .wdata_i   (w2_data_i),
    .re_i      (l2_re_i),
    .raddr_i   (d2_addr_i[$clog2(D2_DEPTH)-1:0]),
    .rdata_o   (d2_ent_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );
endmodule : amp_ilane_lut
