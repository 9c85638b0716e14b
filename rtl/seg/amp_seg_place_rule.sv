// amp_seg_place_rule: provisional region of one segment (output placement page, "Provisional
// region"). From the segment's index k, start S, length L, Huffman mode and the job's dst_cap it
// computes, with one add or compare per cycle, the region's offset from dst (base, a multiple of
// 32) and the bytes the segment may write there (room, 0 when none):
//   lin(x)  = x + (x >> 3) + (x >> 11)   fixed     C = 64
//             x + (x >> 9)               auto      C = 64
//             2x + (x >> 3)              dynamic   C = 1280
//   base    = round up to 32 of lin(S) + k * C
//   room    = min(lin(S + L) + (k + 1) * C, dst_cap) - base, or 0 when that is not positive
// lin(x) + k * C bounds the output of any k segments that together cover x source bytes, so
// the earlier segments' bytes end at or below base and this segment's bytes end at or below
// the next segment's base. Segment 0 gets no room.
// Handshakes: load_i (one cycle) starts the computation; done_o is high from six cycles later
// until the next load_i. Latency: 6 cycles.
module amp_seg_place_rule
  import amp_pkg::*;
  import amp_seg_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Segment
  input  logic                 load_i,
  input  logic [SEG_IDX_W-1:0] seg_i,
  input  logic [    LEN_W-1:0] start_i,
  input  logic [    LEN_W-1:0] len_i,
  input  logic [          1:0] huff_i,
  input  logic [    LEN_W-1:0] cap_i,
  // Region
  output logic                 done_o,
  output logic [    LEN_W-1:0] base_o,
  output logic [    LEN_W-1:0] room_o
);
  localparam int unsigned BW = LEN_W + 3;  // bounds up to about 2.2 * 2^LEN_W
  localparam int unsigned STEPS = 6;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam logic [BW-1:0] C_SMALL = BW'(64);  // per segment: fixed and auto
  localparam logic [BW-1:0] C_DYN = BW'(1280);  // per segment: dynamic (1024 + 256)
  localparam logic [BW-1:0] ALIGN_M1 = BW'(31);

  logic [   STEP_W-1:0] step_q;
  logic [SEG_IDX_W-1:0] seg_q;
  logic [          1:0] huff_q;
  logic [    LEN_W-1:0] cap_q;
  logic [       BW-1:0] s_q;  // S
  logic [       BW-1:0] e_q;  // S + L
  logic [       BW-1:0] ls_q;  // lin(S), built in two adds
  logic [       BW-1:0] le_q;  // lin(S + L)
  logic [       BW-1:0] kc;  // k * C
  logic [       BW-1:0] k1c;  // (k + 1) * C
  logic [       BW-1:0] bs_q;  // lin(S) + k * C, then rounded up
  logic [       BW-1:0] be_q;  // lin(S + L) + (k + 1) * C, then the limit
  logic [       BW-1:0] room_q;
  logic [       BW-1:0] a_s;
  logic [       BW-1:0] a_e;
  logic [       BW-1:0] t_s;
  logic [       BW-1:0] t_e;

  // First add of lin(): the scaled term and the larger shift.
  always_comb begin
    unique case (huff_q)
      HUFF_DYNAMIC: begin
        a_s = (s_q << 1) + (s_q >> 3);
        a_e = (e_q << 1) + (e_q >> 3);
        t_s = '0;
        t_e = '0;
      end
      HUFF_AUTO: begin
        a_s = s_q + (s_q >> 9);
        a_e = e_q + (e_q >> 9);
        t_s = '0;
        t_e = '0;
      end
      default: begin
        a_s = s_q + (s_q >> 3);
        a_e = e_q + (e_q >> 3);
        t_s = s_q >> 11;
        t_e = e_q >> 11;
      end
    endcase
  end

  // k * C and (k + 1) * C as shifts of the index.
  assign kc = (huff_q == HUFF_DYNAMIC) ? (BW'(seg_q) << 10) + (BW'(seg_q) << 8) : (BW'(seg_q) << 6);
  assign k1c = kc + ((huff_q == HUFF_DYNAMIC) ? C_DYN : C_SMALL);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (load_i) begin
      step_q <= STEP_W'(1);
    end else if (step_q != '0 && step_q != STEP_W'(STEPS)) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      seg_q  <= seg_i;
      huff_q <= huff_i;
      cap_q  <= cap_i;
      s_q    <= BW'(start_i);
      e_q    <= BW'(start_i) + BW'(len_i);
    end
    unique case (step_q)
      STEP_W'(1): begin
        ls_q <= a_s;
        le_q <= a_e;
      end
      STEP_W'(2): begin
        ls_q <= ls_q + t_s;
        le_q <= le_q + t_e;
      end
      STEP_W'(3): begin
        bs_q <= ls_q + kc;
        be_q <= le_q + k1c;
      end
      STEP_W'(4): begin
        bs_q <= (bs_q + ALIGN_M1) & ~ALIGN_M1;
        be_q <= (be_q > BW'(cap_q)) ? BW'(cap_q) : be_q;
      end
      STEP_W'(5): begin
        room_q <= (be_q > bs_q && seg_q != '0) ? be_q - bs_q : '0;
      end
      default: begin
      end
    endcase
  end

  assign done_o = (step_q == STEP_W'(STEPS));
  // A base past the capacity has no room, so its high bits are never used.
  assign base_o = bs_q[LEN_W-1:0];
  assign room_o = room_q[LEN_W-1:0];

  logic unused_high;
  assign unused_high = ^{bs_q[BW-1:LEN_W], room_q[BW-1:LEN_W]};
endmodule : amp_seg_place_rule
