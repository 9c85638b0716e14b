// amp_seg_sched_chk: checker bound to amp_seg_sched. done held with stable tag and result
// until ready; a lane start is one-hot and goes to an idle lane (segments are issued after
// their job is taken; the order of a job's segments is amp_seg_issue_chk's); results are taken
// only from requesting lanes, one at a time.
module amp_seg_sched_chk
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES = 4
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  // Jobs and results
  input logic                         job_valid,
  input logic                         job_ready,
  input logic                         done_valid,
  input logic                         done_ready,
  input logic        [     TAG_W-1:0] done_tag,
  input job_result_t                  done_result,
  // Lanes
  input logic        [NUM_CLANES-1:0] lane_idle_i,
  input logic        [NUM_CLANES-1:0] lane_start_o,
  input logic        [NUM_CLANES-1:0] lane_res_valid_i,
  input logic        [NUM_CLANES-1:0] lane_res_ready_o
);
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid && !done_ready |=> done_valid && $stable(
      done_tag
  ) && $stable(
      done_result
  ));

  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid && !job_ready |=> job_valid);

  a_start_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_start_o));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_start_o & ~lane_idle_i) == '0);

  a_res_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_res_ready_o));

  a_res_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_res_ready_o & ~lane_res_valid_i) == '0);
endmodule : amp_seg_sched_chk
