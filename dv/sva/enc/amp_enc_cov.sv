// amp_enc_cov: functional coverage of the tokens an encoder (amp_enc) takes, passive; no
// assertions. Covergroup: for every match token of a taken token beat, the distance (each of 1
// to 15, the overlapping copies, and the largest, 32768) and the length (3 and 258). Test plan:
// "Compression" (overlapping matches at every distance 1 to 15; a match of length 258).
module amp_enc_cov
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK = 8,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1)
) (
  input logic               clk_i,
  input logic               rst_ni,
  // Token port
  input logic               tok_valid,
  input logic               tok_ready,
  input token_t [N_TOK-1:0] tok_tok,
  input logic   [CNT_W-1:0] tok_count
);
  covergroup cg_enc_match with function sample (token_t tok);
    cp_dist: coverpoint tok.dist_m1 {
      bins d_1 = {0};
      bins d_2 = {1};
      bins d_3 = {2};
      bins d_4 = {3};
      bins d_5 = {4};
      bins d_6 = {5};
      bins d_7 = {6};
      bins d_8 = {7};
      bins d_9 = {8};
      bins d_10 = {9};
      bins d_11 = {10};
      bins d_12 = {11};
      bins d_13 = {12};
      bins d_14 = {13};
      bins d_15 = {14};
      bins d_max = {15'h7FFF};
    }
    cp_len: coverpoint tok.lit_or_len {bins len_3 = {8'd0}; bins len_258 = {8'd255};}
  endgroup

  cg_enc_match cg_enc_match_i = new();

  always_ff @(posedge clk_i) begin
    if (rst_ni && tok_valid && tok_ready) begin
      for (int unsigned k = 0; k < N_TOK; k++) begin
        if (k < 32'(tok_count) && tok_tok[k].is_match) begin
          cg_enc_match_i.sample(tok_tok[k]);
        end
      end
    end
  end
endmodule : amp_enc_cov
