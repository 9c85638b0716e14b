// amp_enc_cnt: source bytes of the encoder's blocks, for stored blocks and their re-read offset.
// A: per slot the bytes each taken token beat covers (1 for a literal, the match length). B:
// their sum. C: the block's running count; a beat that ends a block registers the block's
// bytes (blk_bytes_o). D: the segment offset of the next block, the offset of the block just
// ended kept. E: seg_start + that offset (blk_src_o). busy_o is high while any stage holds a
// beat; the outputs describe the last ended block once busy_o is low.
// Handshakes: none (beat_i is a taken beat). Latency: the outputs are settled 5 cycles after
// the block's last beat is taken.
module amp_enc_cnt
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK = SRV_CLANE_BYTES,
  localparam int unsigned CNT_W = $clog2(N_TOK + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // Segment start: clears the offset
  input  logic               seg_start_i,
  input  logic   [LEN_W-1:0] seg_first_i,  // the segment's first source byte (job offset)
  // Taken token beats
  input  logic               beat_i,
  input  token_t [N_TOK-1:0] tok_i,
  input  logic   [CNT_W-1:0] count_i,
  input  logic               end_i,        // the beat ends its block
  // Last ended block
  output logic               busy_o,
  output logic   [     15:0] blk_bytes_o,  // 1 .. 65535
  output logic   [LEN_W-1:0] blk_src_o     // its first byte, job offset
);
  localparam int unsigned SB_W = 9;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned BLK_W = 16;

  logic                       a_valid_q;
  logic                       a_end_q;
  logic [N_TOK-1:0][SB_W-1:0] a_bytes_q;
  logic                       b_valid_q;
  logic                       b_end_q;
  logic [SUM_W-1:0]           b_sum_q;
  logic [SUM_W-1:0]           sum_d;
  logic [BLK_W-1:0]           c_run_q;  // bytes of the open block before the beat in B
  logic                       c_done_q;  // a block ended: c_bytes_q is its size
  logic [BLK_W-1:0]           c_bytes_q;
  logic                       d_done_q;
  logic [LEN_W-1:0]           d_off_q;  // segment offset of the next block
  logic [LEN_W-1:0]           d_prev_q;  // segment offset of the block that ended
  logic                       e_done_q;
  logic [LEN_W-1:0]           e_src_q;
  logic [LEN_W-1:0]           seg_first_q;

  // A
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= beat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      a_end_q <= end_i;
      for (int unsigned i = 0; i < N_TOK; i++) begin
        if (CNT_W'(i) >= count_i) begin
          a_bytes_q[i] <= '0;
        end else if (tok_i[i].is_match) begin
          a_bytes_q[i] <= SB_W'(tok_i[i].lit_or_len) + SB_W'(MIN_MATCH);
        end else begin
          a_bytes_q[i] <= SB_W'(1);
        end
      end
    end
  end

  // B
  always_comb begin
    sum_d = '0;
    for (int unsigned i = 0; i < N_TOK; i++) begin
      sum_d = sum_d + SUM_W'(a_bytes_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_end_q <= a_end_q;
      b_sum_q <= sum_d;
    end
  end

  // C
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_run_q  <= '0;
      c_done_q <= 1'b0;
    end else begin
      c_done_q <= b_valid_q && b_end_q;
      if (b_valid_q) begin
        c_run_q <= b_end_q ? '0 : (c_run_q + BLK_W'(b_sum_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && b_end_q) begin
      c_bytes_q <= c_run_q + BLK_W'(b_sum_q);
    end
  end

  // D and E
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_done_q <= 1'b0;
      e_done_q <= 1'b0;
      d_off_q  <= '0;
    end else begin
      d_done_q <= c_done_q;
      e_done_q <= d_done_q;
      if (seg_start_i) begin
        d_off_q <= '0;
      end else if (c_done_q) begin
        d_off_q <= d_off_q + LEN_W'(c_bytes_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_start_i) begin
      seg_first_q <= seg_first_i;
    end
    if (c_done_q) begin
      d_prev_q <= d_off_q;
    end
    if (d_done_q) begin
      e_src_q <= seg_first_q + d_prev_q;
    end
  end

  assign busy_o      = a_valid_q || b_valid_q || c_done_q || d_done_q || e_done_q;
  assign blk_bytes_o = c_bytes_q;
  assign blk_src_o   = e_src_q;
endmodule : amp_enc_cnt
