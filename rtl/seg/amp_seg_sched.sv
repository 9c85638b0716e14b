// amp_seg_sched: job scheduler of the segment unit. Takes compress jobs in dispatch order, one
// per cycle at most: a huff=fixed job goes whole to the idle lane with the lowest index (start
// pulse with the job on a shared bus); a huff=dynamic or huff=auto job completes at once with
// UNSUPPORTED / UNSUP_HUFF from its own result register, without a lane. job.ready is high
// when the job can be placed. Lane results and the unsupported result are selected round
// robin into the done output register, which holds tag and result stable until done.ready.
// Latency: start the cycle a job is taken; a result reaches done one cycle after its request.
module amp_seg_sched
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES = 4
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  // Jobs from the queue manager
         amp_job_if.dst                              job,
  // Results to the queue manager
         amp_done_if.src                             done,
  // Lane start
  input  logic           [NUM_CLANES-1:0]            lane_idle_i,
  output logic           [NUM_CLANES-1:0]            lane_start_o,
  output logic           [     TAG_W-1:0]            start_tag_o,
  output desc_t                                      start_desc_o,
  // Lane results (valid/ready)
  input  logic           [NUM_CLANES-1:0]            lane_res_valid_i,
  output logic           [NUM_CLANES-1:0]            lane_res_ready_o,
  input  logic           [NUM_CLANES-1:0][TAG_W-1:0] lane_res_tag_i,
  input  job_result_t    [NUM_CLANES-1:0]            lane_res_i
);
  localparam int unsigned NUM_SRC = NUM_CLANES + 1;  // lanes, then the unsupported result
  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned UNSUP_SRC = NUM_CLANES;

  logic                         job_unsup;
  logic                         any_idle;
  logic        [NUM_CLANES-1:0] first_idle;
  logic                         take_fixed;
  logic                         take_unsup;
  logic                         unsup_valid_q;
  logic        [     TAG_W-1:0] unsup_tag_q;
  // Result selection
  logic        [   NUM_SRC-1:0] src_req;
  logic        [   NUM_SRC-1:0] src_gnt;
  logic        [     SRC_W-1:0] src_idx;
  logic                         src_valid;
  logic                         load_done;
  logic                         done_valid_q;
  logic        [     TAG_W-1:0] done_tag_q;
  job_result_t                  done_result_q;
  logic        [     TAG_W-1:0] sel_tag;
  job_result_t                  sel_result;
  job_result_t                  unsup_result;
  logic        [     QID_W-1:0] unused_qid;

  assign unused_qid = job.qid;

  // -------------------------------------------------------------------------------------------
  // Job placement
  // -------------------------------------------------------------------------------------------
  assign job_unsup = (job.desc.ctrl.huff != HUFF_FIXED);
  assign any_idle = (lane_idle_i != '0);
  assign first_idle = lane_idle_i & (~lane_idle_i + 1'b1);

  assign job.ready = job_unsup ? ~unsup_valid_q : any_idle;
  assign take_fixed = job.valid & ~job_unsup & any_idle;
  assign take_unsup = job.valid & job_unsup & ~unsup_valid_q;

  assign lane_start_o = take_fixed ? first_idle : '0;
  assign start_tag_o = job.tag;
  assign start_desc_o = job.desc;

  always_comb begin
    unsup_result        = '0;
    unsup_result.status = ST_UNSUPPORTED;
    unsup_result.err    = ERR_UNSUP_HUFF;
  end

  // -------------------------------------------------------------------------------------------
  // Result selection into the done register
  // -------------------------------------------------------------------------------------------
  assign src_req   = {unsup_valid_q, lane_res_valid_i};
  assign load_done = src_valid & (~done_valid_q | done.ready);

  amp_rr_arb #(
    .N(NUM_SRC)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (src_req),
    .advance_i  (load_done),
    .gnt_o      (src_gnt),
    .gnt_idx_o  (src_idx),
    .gnt_valid_o(src_valid)
  );

  always_comb begin
    if (src_idx == SRC_W'(UNSUP_SRC)) begin
      sel_tag    = unsup_tag_q;
      sel_result = unsup_result;
    end else begin
      sel_tag    = lane_res_tag_i[src_idx];
      sel_result = lane_res_i[src_idx];
    end
  end

  assign lane_res_ready_o = load_done ? src_gnt[NUM_CLANES-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unsup_valid_q <= 1'b0;
      done_valid_q  <= 1'b0;
    end else begin
      if (take_unsup) begin
        unsup_valid_q <= 1'b1;
      end else if (load_done && src_gnt[UNSUP_SRC]) begin
        unsup_valid_q <= 1'b0;
      end
      if (load_done) begin
        done_valid_q <= 1'b1;
      end else if (done.ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_unsup) begin
      unsup_tag_q <= job.tag;
    end
    if (load_done) begin
      done_tag_q    <= sel_tag;
      done_result_q <= sel_result;
    end
  end

  assign done.valid  = done_valid_q;
  assign done.tag    = done_tag_q;
  assign done.result = done_result_q;
endmodule : amp_seg_sched
