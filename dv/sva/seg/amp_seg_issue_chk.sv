// amp_seg_issue_chk: checker bound to amp_seg_sched, written from the segment unit page ("Split
// and issue"): at most one segment start per cycle (one-hot), only to an idle lane; per job slot
// the segments are issued in order k = 0, 1, ...: segment 0 has first_seg, seg_start 0 and no
// prime but a preset dictionary (1 .. DICT_MAX bytes; dict on segment 0 only); every later one
// starts where the previous one ended, with the same job length and a prime that is the same
// for all of them and at most the window; a segment has last_seg exactly
// when it ends at the job length (so the lengths add up to src_len); a segment is empty only in
// a job of zero bytes; last_seg is the last issue of the slot; a segment index is below the
// conveyor's SEG_MAX = 2 * NUM_CLANES. Covers: the last possible segment index, a fourth
// segment, a job split over two lanes.
module amp_seg_issue_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned CWIN_BYTES = 32768,
  parameter  int unsigned IDX_W      = 3,
  localparam int unsigned SEG_MAX    = 2 * NUM_CLANES,
  localparam int unsigned JOB_SLOTS  = 2 * NUM_CLANES,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic     [NUM_CLANES-1:0] lane_idle_i,
  input logic     [NUM_CLANES-1:0] lane_start_o,
  input seg_cmd_t                  start_cmd_o,
  input logic     [    SLOT_W-1:0] start_slot_o,
  input logic     [     IDX_W-1:0] start_seg_o,
  input logic     [ JOB_SLOTS-1:0] slot_start_o
);
  logic [LEN_W-1:0] next_start_q[JOB_SLOTS];
  logic [IDX_W:0] next_idx_q[JOB_SLOTS];
  logic [LEN_W-1:0] prime_q[JOB_SLOTS];
  logic [LEN_W-1:0] job_len_q[JOB_SLOTS];
  logic open_q[JOB_SLOTS];  // segment 0 issued, last not yet
  logic slot_open;  // the issuing slot holds an unfinished job
  logic issue;
  seg_cmd_t c;
  logic [LEN_W:0] seg_end;

  assign issue     = |lane_start_o;
  assign c         = start_cmd_o;
  assign seg_end   = (LEN_W + 1)'(c.seg_start) + (LEN_W + 1)'(c.seg_len);
  // A stopped job leaves segments unissued; the slot's next job starts it afresh.
  assign slot_open = open_q[start_slot_o] && !slot_start_o[start_slot_o];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        open_q[s] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (slot_start_o[s]) open_q[s] <= 1'b0;
      end
      if (issue) open_q[start_slot_o] <= !c.last_seg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      next_start_q[start_slot_o] <= c.seg_start + c.seg_len;
      next_idx_q[start_slot_o]   <= (IDX_W + 1)'(start_seg_o) + 1'b1;
      prime_q[start_slot_o]      <= c.prime_len;
      job_len_q[start_slot_o]    <= c.job_len;
    end
  end

  a_start_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_start_o));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_start_o & ~lane_idle_i) == '0);
  a_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && start_seg_o == '0 |->
      c.first_seg && c.seg_start == '0 && (c.dict || c.prime_len == '0) && !slot_open);
  // A preset dictionary is the whole prime of segment 0 and of no other segment.
  a_dict_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && c.dict |-> start_seg_o == '0 && c.prime_len != '0 &&
      32'(c.prime_len) <= DICT_MAX && c.dict_id == '0);
  a_dict_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && !c.dict |-> c.dict_addr == '0 && c.dict_id == '0);
  a_next_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && start_seg_o != '0 |->
      !c.first_seg && slot_open && (IDX_W + 1)'(start_seg_o) == next_idx_q[start_slot_o] &&
      c.seg_start == next_start_q[start_slot_o] && c.job_len == job_len_q[start_slot_o]);
  a_prime_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && 32'(start_seg_o) > 1 |-> c.prime_len == prime_q[start_slot_o]);
  a_prime_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && !c.dict |-> 32'(c.prime_len) <= CWIN_BYTES && c.prime_len <= c.seg_start);
  a_last_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> c.last_seg == (seg_end == (LEN_W + 1)'(c.job_len)) &&
      seg_end <= (LEN_W + 1)'(c.job_len));
  a_seg_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> 32'(start_seg_o) < SEG_MAX);
  a_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && c.job_len != '0 |-> c.seg_len != '0);

  c_seg_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && 32'(start_seg_o) == SEG_MAX - 1);
  c_fourth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && 32'(start_seg_o) == 3);
  c_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && 32'(start_seg_o) == 1 && c.last_seg);
endmodule : amp_seg_issue_chk
