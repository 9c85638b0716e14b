// amp_htb_sort4: sorts up to NS leaves by key {alphabet, weight} for the sorter's insert port, in
// one register stage. A valid slot's rank is the number of valid slots with a smaller key plus
// the valid slots before it with an equal key (equal keys keep slot order, which is symbol
// order); output slot r takes the slot of rank r, so the valid outputs are slots 0 .. n-1.
// Latency: one cycle; a new set every cycle.
module amp_htb_sort4 #(
  parameter  int unsigned NS    = 4,
  parameter  int unsigned WGT_W = 24,
  parameter  int unsigned SYM_W = 9,
  localparam int unsigned RK_W  = $clog2(NS + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // Leaves in symbol order, any valid slots
  input  logic [NS-1:0]            in_valid_i,
  input  logic [NS-1:0]            in_alph_i,
  input  logic [NS-1:0][WGT_W-1:0] in_wgt_i,
  input  logic [NS-1:0][SYM_W-1:0] in_sym_i,
  // Sorted leaves, valid slots from 0
  output logic [NS-1:0]            out_valid_o,
  output logic [NS-1:0]            out_alph_o,
  output logic [NS-1:0][WGT_W-1:0] out_wgt_o,
  output logic [NS-1:0][SYM_W-1:0] out_sym_o
);
  // Parameter checks at elaboration
  if (NS < 1 || NS > 8) begin : g_param_check0
    $error("amp_htb_sort4: NS must be 1 to 8");
  end

  logic [  NS-1:0][RK_W-1:0] rank;
  logic [RK_W-1:0]           n_valid;

  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      rank[k] = '0;
      for (int unsigned o = 0; o < NS; o++) begin
        if ((o != k) && in_valid_i[o] &&
            (({in_alph_i[o], in_wgt_i[o]} < {in_alph_i[k], in_wgt_i[k]}) ||
             (({in_alph_i[o], in_wgt_i[o]} == {in_alph_i[k], in_wgt_i[k]}) && (o < k)))) begin
          rank[k] = rank[k] + RK_W'(1);
        end
      end
    end
  end

  assign n_valid = RK_W'($countones(in_valid_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= '0;
    end else begin
      for (int unsigned r = 0; r < NS; r++) begin
        out_valid_o[r] <= (RK_W'(r) < n_valid);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i != '0) begin
      for (int unsigned r = 0; r < NS; r++) begin
        for (int unsigned k = 0; k < NS; k++) begin
          if (in_valid_i[k] && (rank[k] == RK_W'(r))) begin
            out_alph_o[r] <= in_alph_i[k];
            out_wgt_o[r]  <= in_wgt_i[k];
            out_sym_o[r]  <= in_sym_i[k];
          end
        end
      end
    end
  end
endmodule : amp_htb_sort4
