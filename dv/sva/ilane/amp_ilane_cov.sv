// amp_ilane_cov: functional coverage of an inflate lane (amp_ilane), passive; no assertions.
// Covergroups: the type of every block header the decoder takes (stored, fixed, dynamic and the
// reserved type, an error), each gzip header flag (FTEXT, FHCRC, FEXTRA, FNAME, FCOMMENT, RFC
// 1952 section 2.3.1) when the header's FLG byte is taken, and the distance of every copy the
// copy engine starts: each of 1 to 15 (replicated copies) and 32768. Test plan:
// "Decompression".
module amp_ilane_cov (
  input logic        clk_i,
  input logic        rst_ni,
  // Block header taken by the decoder and its BTYPE bits
  input logic        bhdr_take,
  input logic [ 1:0] bhdr_type,
  // gzip header: FLG byte state of the framing parser, the captured FLG byte
  input logic        in_gflg,
  input logic [ 7:0] gz_flg,
  // Copy engine: a copy generated and its distance
  input logic        gen_copy,
  input logic [15:0] gen_dist
);
  localparam int unsigned MAX_DISTANCE = 32768;

  // FLG is captured every cycle of its state; it is complete in the cycle the state is left.
  logic in_gflg_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_gflg_q <= 1'b0;
    end else begin
      in_gflg_q <= in_gflg;
    end
  end

  covergroup cg_ilane_block @(posedge clk_i iff (rst_ni && bhdr_take));
    cp_btype: coverpoint bhdr_type {
      bins stored = {2'b00}; bins fixed = {2'b01}; bins dynamic = {2'b10}; bins reserved = {2'b11};
    }
  endgroup

  covergroup cg_ilane_gzip_flags @(posedge clk_i iff (rst_ni && in_gflg_q && !in_gflg));
    cp_ftext: coverpoint gz_flg[0] {bins set = {1'b1};}
    cp_fhcrc: coverpoint gz_flg[1] {bins set = {1'b1};}
    cp_fextra: coverpoint gz_flg[2] {bins set = {1'b1};}
    cp_fname: coverpoint gz_flg[3] {bins set = {1'b1};}
    cp_fcomment: coverpoint gz_flg[4] {bins set = {1'b1};}
    cp_none: coverpoint gz_flg[4:0] {bins none = {5'd0}; bins all = {5'h1F};}
  endgroup

  covergroup cg_ilane_copy @(posedge clk_i iff (rst_ni && gen_copy));
    cp_dist: coverpoint gen_dist {
      bins d_1 = {1};
      bins d_2 = {2};
      bins d_3 = {3};
      bins d_4 = {4};
      bins d_5 = {5};
      bins d_6 = {6};
      bins d_7 = {7};
      bins d_8 = {8};
      bins d_9 = {9};
      bins d_10 = {10};
      bins d_11 = {11};
      bins d_12 = {12};
      bins d_13 = {13};
      bins d_14 = {14};
      bins d_15 = {15};
      bins d_max = {MAX_DISTANCE};
    }
  endgroup

  cg_ilane_block      cg_ilane_block_i = new();
  cg_ilane_gzip_flags cg_ilane_gzip_flags_i = new();
  cg_ilane_copy       cg_ilane_copy_i = new();
endmodule : amp_ilane_cov
