// amp_job_if: job dispatch from the queue manager to a unit (valid/ready).
// Carries the job tag (descriptor cache index), the queue (qid) and the descriptor as fetched.
interface amp_job_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic              valid;
  logic              ready;
  logic  [TAG_W-1:0] tag;
  logic  [QID_W-1:0] qid;
  desc_t             desc;

  modport src(output valid, input ready, output tag, output qid, output desc);
  modport dst(input valid, output ready, input tag, input qid, input desc);
  modport mon(input valid, input ready, input tag, input qid, input desc);
endinterface : amp_job_if
