// amp_mlane_best_chk: bound checker of the lane's level-best chain passes (passive).
// Checks: at fast and default every record the assembler presents has pass 0; at level best a
// record presented at pass k < 3 in an enabled cycle is presented again, unchanged, at pass
// k + 1 in the next enabled cycle (the same window: position, prime and last flags), and a
// pass k >= 1 is presented only right after pass k - 1
// (so pass 0 follows pass 3 or a bubble); every record C2 offers to PR at level best is its
// last pass (pass 3, tracked here from C1's pass on the front enable); at level best a write of
// chain part k >= 1 to a bank follows, in the previous enabled cycle, a write of part k - 1 to
// the same bank; the chain event is at most 2W and 0 outside level best. The trackers restart
// at a segment start (the pipeline is empty then). Reset disables every property.
module amp_mlane_best_chk #(
  parameter int unsigned W = 8,
  parameter int unsigned B = 16
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         en_i,       // front enable
  input logic         start_i,    // segment start
  input logic         best_i,     // level best (registered with the command)
  // Assembler
  input logic         asm_valid,
  input logic [  1:0] asm_pass,
  input logic [ 31:0] asm_gpos,   // lane position of the record's window
  input logic         asm_prime,  // a prime window
  input logic         asm_last,   // the segment's last window
  // Compare stages
  input logic         c1_valid,
  input logic [  1:0] c1_pass,
  input logic         c2_valid,   // C2 offers a record to PR
  // Hash table writes (RD stage)
  input logic [B-1:0] wr_has,
  input logic [  1:0] rd_pass,
  // Event
  input logic [  7:0] evt_chain
);
  localparam logic [1:0] LAST_PASS = 2'd3;

  logic         present;
  logic         prev_present_q;  // the previous enabled cycle presented a record
  logic [  1:0] prev_pass_q;
  logic [ 31:0] prev_gpos_q;
  logic         prev_prime_q;
  logic         prev_last_q;
  logic [  1:0] c2_pass_q;  // pass of the record in C2
  logic [B-1:0] prev_wr_q;  // the previous enabled cycle wrote the bank
  logic [  1:0] prev_wr_pass_q;

  assign present = en_i && asm_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      prev_present_q <= 1'b0;
      prev_pass_q    <= '0;
      prev_wr_q      <= '0;
      prev_wr_pass_q <= '0;
    end else if (en_i) begin
      prev_present_q <= asm_valid;
      prev_pass_q    <= asm_pass;
      prev_wr_q      <= wr_has;
      prev_wr_pass_q <= rd_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      prev_gpos_q  <= asm_gpos;
      prev_prime_q <= asm_prime;
      prev_last_q  <= asm_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_pass_q <= '0;
    end else if (en_i && c1_valid) begin
      c2_pass_q <= c1_pass;
    end
  end

  a_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) present && !best_i |-> asm_pass == 2'd0);

  a_next_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && !start_i && best_i && prev_present_q && (prev_pass_q != LAST_PASS) |->
      asm_valid && (asm_pass == prev_pass_q + 2'd1) && (asm_gpos == prev_gpos_q) &&
      (asm_prime == prev_prime_q) && (asm_last == prev_last_q));

  a_pass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    present && !start_i && best_i && (asm_pass != 2'd0) |->
      prev_present_q && (prev_pass_q == asm_pass - 2'd1));

  a_c2_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    c2_valid && best_i |-> c2_pass_q == LAST_PASS);

  for (genvar b = 0; b < B; b++) begin : g_bank
    a_part_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      en_i && !start_i && best_i && wr_has[b] && (rd_pass != 2'd0) |->
        prev_wr_q[b] && (prev_wr_pass_q == rd_pass - 2'd1));
  end

  a_chain_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_chain <= 8'(2 * W));

  a_chain_best_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !best_i |-> evt_chain == 8'h00);
endmodule : amp_mlane_best_chk
