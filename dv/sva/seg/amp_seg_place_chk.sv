// amp_seg_place_chk: checker bound to amp_seg_place (slot bookkeeping of the output placement),
// written from the output placement page. Per job slot, next_seg never decreases except when
// the slot starts (then it and next_off are 0), moves on only when the channel of its segment
// has a final size, by one, and never passes the conveyor's largest segment count
// (SEG_MAX = 2 * NUM_CLANES; the slot's own count is checked by amp_seg_next_chk); next_off grows
// by exactly the size of the segment that moved it on and is stable otherwise; at most one channel
// of a slot holds the slot's next segment (the one-hot select of the offset). Covers: a slot
// that reaches its fourth segment, a slot past its SEG_MAX - 1st.
module amp_seg_place_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned CNT_W      = 4,
  localparam int unsigned SEG_MAX    = 2 * NUM_CLANES,
  parameter  int unsigned JOB_SLOTS  = 2 * NUM_CLANES,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input logic [ JOB_SLOTS-1:0]             slot_start_i,
  input logic [NUM_CLANES-1:0]             ch_is_next,
  input logic [NUM_CLANES-1:0]             ch_size_valid,
  input logic [NUM_CLANES-1:0][SLOT_W-1:0] ch_slot,
  input logic [NUM_CLANES-1:0][ LEN_W-1:0] ch_size,
  input logic [NUM_CLANES-1:0]             ch_off_valid,
  input logic [NUM_CLANES-1:0][ LEN_W-1:0] ch_base,
  input logic [ JOB_SLOTS-1:0][ CNT_W-1:0] next_seg_q,
  input logic [ JOB_SLOTS-1:0][ LEN_W-1:0] next_off_q
);
  // A channel is given its offset only while it holds its slot's next segment, and the offset is
  // the slot's running sum of the earlier segments' sizes.
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_ch
    a_off_is_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ch_off_valid[l] |-> ch_is_next[l] && ch_base[l] == next_off_q[ch_slot[l]]);
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    int unsigned             nnext;
    logic        [LEN_W-1:0] adv_size;
    logic                    adv;
    // The previous cycle's bookkeeping, registered here (not by $past) so that the values of
    // combinational signals are those before the clock edge.
    logic                    adv_q;
    logic        [LEN_W-1:0] adv_size_q;
    logic                    start_q;
    logic        [CNT_W-1:0] seg_q;
    logic        [LEN_W-1:0] off_q;
    logic                    valid_q;

    always_comb begin
      nnext    = 0;
      adv      = 1'b0;
      adv_size = '0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (ch_is_next[l] && ch_slot[l] == SLOT_W'(s)) begin
          nnext++;
          if (ch_size_valid[l]) begin
            adv      = 1'b1;
            adv_size = ch_size[l];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= 1'b1;
      end
      adv_q      <= adv;
      adv_size_q <= adv_size;
      start_q    <= slot_start_i[s];
      seg_q      <= next_seg_q[s];
      off_q      <= next_off_q[s];
    end

    a_one_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) nnext <= 1);
    a_next_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(next_seg_q[s]) <= SEG_MAX);
    a_start_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q && start_q |-> next_seg_q[s] == '0 && next_off_q[s] == '0);
    a_next_moves_with_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q && !start_q && adv_q |->
        next_seg_q[s] == seg_q + 1'b1 && next_off_q[s] == off_q + adv_size_q);
    a_next_still :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q && !start_q && !adv_q |-> next_seg_q[s] == seg_q && next_off_q[s] == off_q);

    c_fourth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(next_seg_q[s]) == 3);
    c_max :
    cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(next_seg_q[s]) == SEG_MAX - 1);
  end
endmodule : amp_seg_place_chk
