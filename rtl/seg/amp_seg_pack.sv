// amp_seg_pack: lane packer of a feeder. Joins pieces of up to W = CLANE_BYTES bytes (from byte
// 0, any count) into a byte stream of full W-byte beats, the last beat partial: a residue of
// r < W bytes waits in a register and each piece is placed behind it (a 2W-byte window), so a
// prime whose length is not a multiple of W and the segment that follows form one stream. A
// piece with final ends the stream; when the residue and that piece exceed W bytes, one more
// cycle sends the rest. With r = 0 a piece passes unshifted.
// Handshakes: in valid/ready (ready combinational from the output's ready), out valid/ready.
// Latency: none (combinational from the piece and the residue register).
module amp_seg_pack #(
  parameter  int unsigned W     = 8,
  localparam int unsigned CNT_W = $clog2(W + 1),
  localparam int unsigned R_W   = (W > 1) ? $clog2(W) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // Pieces
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [  W*8-1:0] in_data_i,
  input  logic [CNT_W-1:0] in_nbytes_i,
  input  logic             in_final_i,
  // Stream
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [  W*8-1:0] out_data_o,
  output logic [CNT_W-1:0] out_nbytes_o,
  output logic             out_last_o
);
  localparam int unsigned TOT_W = CNT_W + 1;  // r + n, up to 2W - 1

  logic [  W*8-1:0] res_q;
  logic [    R_W:0] rcnt_q;  // residue bytes, 0 .. W-1
  logic             flush_q;  // the stream's rest waits in the residue
  logic [  W*8-1:0] res_mask;  // the residue's bytes; the others are left from earlier beats
  logic [2*W*8-1:0] window;
  logic [TOT_W-1:0] total;
  logic             full_beat;
  logic             fire_in;
  logic             fire_out;

  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      res_mask[b*8+:8] = (b < 32'(rcnt_q)) ? 8'hFF : 8'h00;
    end
  end

  // The piece placed behind the residue: bytes r .. r+n-1 of the window.
  assign window = {{(W * 8) {1'b0}}, res_q & res_mask} |
      ({{(W * 8) {1'b0}}, in_data_i} << (rcnt_q * 8));
  assign total = TOT_W'(rcnt_q) + TOT_W'(in_nbytes_i);
  assign full_beat = (total >= TOT_W'(W));

  always_comb begin
    if (flush_q) begin
      out_valid_o  = 1'b1;
      out_data_o   = res_q;
      out_nbytes_o = CNT_W'(rcnt_q);
      out_last_o   = 1'b1;
    end else begin
      // A beat leaves when it is full or the stream ends with this piece.
      out_valid_o  = in_valid_i & (full_beat | in_final_i);
      out_data_o   = window[W*8-1:0];
      out_nbytes_o = full_beat ? CNT_W'(W) : CNT_W'(total);
      out_last_o   = in_final_i & (total <= TOT_W'(W));
    end
  end

  // A piece that makes no beat is absorbed into the residue at once.
  assign in_ready_o = ~flush_q & (out_ready_i | ~(full_beat | in_final_i));
  assign fire_in = in_valid_i & in_ready_o;
  assign fire_out = out_valid_o & out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rcnt_q  <= '0;
      flush_q <= 1'b0;
    end else if (flush_q) begin
      if (fire_out) begin
        flush_q <= 1'b0;
        rcnt_q  <= '0;
      end
    end else if (fire_in) begin
      if (in_final_i) begin
        flush_q <= (total > TOT_W'(W));
        rcnt_q  <= (total > TOT_W'(W)) ? (R_W + 1)'(total - TOT_W'(W)) : '0;
      end else begin
        rcnt_q <= full_beat ? (R_W + 1)'(total - TOT_W'(W)) : (R_W + 1)'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_in) begin
      res_q <= full_beat ? window[2*W*8-1:W*8] : window[W*8-1:0];
    end
  end
endmodule : amp_seg_pack
