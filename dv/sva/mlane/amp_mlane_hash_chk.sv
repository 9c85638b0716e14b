// amp_mlane_hash_chk: bound checker of the lane's bank arbitration (passive).
// Checks, per bank and window: the winner grant is one-hot or zero; the granted position is
// hashable and maps to the bank; no lower hashable position maps to the bank. Reset disables
// every property.
module amp_mlane_hash_chk #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned B      = 16,
  localparam int unsigned BANK_W = $clog2(B)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     ar_valid_o,
  input logic [W-1:0]             ar_hashable_o,
  input logic [W-1:0][BANK_W-1:0] ar_bank_o,
  input logic [B-1:0]             ar_win_v_o,
  input logic [B-1:0][     W-1:0] ar_win_oh_o
);
  for (genvar b = 0; b < B; b++) begin : g_bank
    a_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> $onehot0(
        ar_win_oh_o[b]
    ) && (ar_win_v_o[b] == (ar_win_oh_o[b] != '0)));

    for (genvar i = 0; i < W; i++) begin : g_pos
      a_winner_ok :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ar_valid_o && ar_win_oh_o[b][i]
        |-> ar_hashable_o[i] && (ar_bank_o[i] == BANK_W'(b)));

      a_winner_lowest :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ar_valid_o && ar_win_oh_o[b][i]
        |-> (ar_hashable_o & in_bank(
          ar_bank_o, BANK_W'(b)
      ) & ((W'(1) << i) - W'(1))) == '0);
    end
  end

  // Positions whose bank is b (one bit per position).
  function automatic logic [W-1:0] in_bank(input logic [W-1:0][BANK_W-1:0] bank,
                                           input logic [BANK_W-1:0] b);
    for (int unsigned i = 0; i < W; i++) begin
      in_bank[i] = (bank[i] == b);
    end
  endfunction
endmodule : amp_mlane_hash_chk
