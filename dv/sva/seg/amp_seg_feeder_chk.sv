// amp_seg_feeder_chk: checker bound to every amp_seg_feeder. Lane beats held stable until
// ready, nbytes at most CLANE_BYTES and equal to it on every beat but the last; the read
// command (skip included) held stable until ready; read returns of at most DATA_BYTES; start
// only while idle; no data beat to the lane before a job has started; a segment's first read
// command only after the read port was seen idle since the segment's start (no beat of an
// earlier, stopped segment can reach it).
module amp_seg_feeder_chk
  import amp_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1),
  localparam int unsigned LCNT_W      = $clog2(CLANE_BYTES + 1)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  // Start
  input logic                     start_valid_i,
  input logic                     start_ready_o,
  // Read command and return
  input logic                     cmd_valid,
  input logic                     cmd_ready,
  input logic [   AXI_ADDR_W-1:0] cmd_addr,
  input logic [        LEN_W-1:0] cmd_len,
  input logic [        TAG_W-1:0] cmd_tag,
  input logic                     cmd_gather,
  input logic [             15:0] cmd_gather_cnt,
  input logic [        LEN_W-1:0] cmd_skip,
  input logic                     rsp_valid,
  input logic [        CNT_W-1:0] rsp_nbytes,
  input logic                     rd_idle,
  // Lane beats
  input logic                     bytes_valid,
  input logic                     bytes_ready,
  input logic [CLANE_BYTES*8-1:0] bytes_data,
  input logic [       LCNT_W-1:0] bytes_nbytes,
  input logic                     bytes_last
);
  logic job_open_q;
  logic need_idle_q;  // segment started, read port not yet seen idle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      need_idle_q <= 1'b0;
    end else if (start_valid_i && start_ready_o) begin
      need_idle_q <= 1'b1;
    end else if (rd_idle) begin
      need_idle_q <= 1'b0;
    end
  end

  a_cmd_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid |-> !need_idle_q);

  // A job is open from its start until its final lane beat.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (start_valid_i && start_ready_o) begin
      job_open_q <= 1'b1;
    end else if (bytes_valid && bytes_ready && bytes_last) begin
      job_open_q <= 1'b0;
    end
  end

  a_bytes_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bytes_valid && !bytes_ready |=> bytes_valid && $stable(
      bytes_data
  ) && $stable(
      bytes_nbytes
  ) && $stable(
      bytes_last
  ));

  a_bytes_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bytes_valid |-> bytes_nbytes <= LCNT_W'(CLANE_BYTES));

  a_bytes_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bytes_valid && !bytes_last |-> bytes_nbytes == LCNT_W'(CLANE_BYTES));

  a_bytes_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bytes_valid |-> job_open_q);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_i && start_ready_o |-> !job_open_q);

  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_tag
  ) && $stable(
      cmd_gather
  ) && $stable(
      cmd_gather_cnt
  ) && $stable(
      cmd_skip
  ));

  a_cmd_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid |-> cmd_len != '0);

  a_rsp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid |-> rsp_nbytes <= CNT_W'(DATA_BYTES));
endmodule : amp_seg_feeder_chk
