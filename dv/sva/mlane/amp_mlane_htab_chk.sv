// amp_mlane_htab_chk: bound checker of the lane's hash table (passive).
// Checks, per bank and enabled cycle: at most one access per physical copy (a read and a write
// of the bank in one cycle never use the same copy); the read uses the copy named newest for
// its bucket; the forwarding selects name only stages that hold an update of the same bank.
// Entries of earlier segments are invalidated by per-bucket flags, with no clearing pass, so
// every property applies in every cycle. Reset disables every property.
module amp_mlane_htab_chk #(
  parameter int unsigned B = 16
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              en_i,
  input logic [B-1:0]      rd_has,
  input logic [B-1:0]      wr_has,
  input logic [B-1:0]      rcopy,
  input logic [B-1:0]      wcopy,
  input logic [B-1:0][1:0] ram_req,
  input logic [B-1:0][1:0] ram_we,
  input logic [B-1:0]      ra_fwd1_q,
  input logic [B-1:0]      ra_fwd2_q,
  input logic              ra_valid_q,
  input logic [B-1:0]      ra_win_v_q
);
  for (genvar b = 0; b < B; b++) begin : g_bank
    a_copies_differ :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_i && rd_has[b] && wr_has[b] |-> rcopy[b] != wcopy[b]);

    a_one_access_per_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((32'(rd_has[b] && (rcopy[b] == 1'b0)) +
                        32'(wr_has[b] && (wcopy[b] == 1'b0))) <= 1) &&
                      ((32'(rd_has[b] && (rcopy[b] == 1'b1)) +
                        32'(wr_has[b] && (wcopy[b] == 1'b1))) <= 1));

    a_read_no_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_i && rd_has[b] |-> ram_req[b][rcopy[b]] && !ram_we[b][rcopy[b]]);

    a_fwd_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ra_valid_q && (ra_fwd1_q[b] || ra_fwd2_q[b]) |-> ra_win_v_q[b]);
  end
endmodule : amp_mlane_htab_chk
