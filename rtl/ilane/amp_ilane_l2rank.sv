// amp_ilane_l2rank: rank of a code longer than the first level among the long codes of its
// table, from the next 15 bits of the window (first bit of the code in bits_i[0]). The code
// length is the shortest length above the first level whose limit (first code + count) exceeds
// the leading bits, most significant first; the rank is the rank base of that length plus the
// code minus the first code of that length. hit_o is low when no length matches (a bit pattern
// with no code). dist_i selects the distance table, else the literal/length table.
// Combinational; the decoder registers the rank before the second-level read. No handshake.
module amp_ilane_l2rank
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                           dist_i,
  input  logic [  MAX_CL-1:0]            bits_i,
  // Canonical code of each long code length (first code, limit, rank base)
  input  logic [LL_NLONG-1:0][     15:0] ll_first_i,
  input  logic [LL_NLONG-1:0][     15:0] ll_lim_i,
  input  logic [LL_NLONG-1:0][L2_AW-1:0] ll_rbase_i,
  input  logic [ D_NLONG-1:0][     15:0] d_first_i,
  input  logic [ D_NLONG-1:0][     15:0] d_lim_i,
  input  logic [ D_NLONG-1:0][L2_AW-1:0] d_rbase_i,
  // Rank in the second level
  output logic                           hit_o,
  output logic [   L2_AW-1:0]            rank_o
);
  logic [  MAX_CL-1:0]       lv;
  logic [LL_NLONG-1:0][15:0] lc_ll;
  logic [ D_NLONG-1:0][15:0] lc_d;

  // Leading bits most significant first, and the leading code of each long length.
  always_comb begin
    for (int unsigned i = 0; i < MAX_CL; i++) begin
      lv[MAX_CL-1-i] = bits_i[i];
    end
    for (int unsigned k = 0; k < D_NLONG; k++) begin
      lc_d[k] = 16'(lv >> (MAX_CL - D1_BITS - 1 - k));
    end
    for (int unsigned k = 0; k < LL_NLONG; k++) begin
      lc_ll[k] = 16'(lv >> (MAX_CL - LL1_BITS - 1 - k));
    end
  end

  always_comb begin
    hit_o  = 1'b0;
    rank_o = '0;
    if (dist_i) begin
      for (int k = D_NLONG - 1; k >= 0; k--) begin
        if (lc_d[k] < d_lim_i[k]) begin
          hit_o  = 1'b1;
          rank_o = d_rbase_i[k] + L2_AW'(lc_d[k] - d_first_i[k]);
        end
      end
    end else begin
      for (int k = LL_NLONG - 1; k >= 0; k--) begin
        if (lc_ll[k] < ll_lim_i[k]) begin
          hit_o  = 1'b1;
          rank_o = ll_rbase_i[k] + L2_AW'(lc_ll[k] - ll_first_i[k]);
        end
      end
    end
  end
endmodule : amp_ilane_l2rank
