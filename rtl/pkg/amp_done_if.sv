// amp_done_if: job (or segment) done from a unit to the queue manager (valid/ready).
// Sent only after every data write of the job is durable. One per dispatched job.
interface amp_done_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic                    valid;
  logic                    ready;
  logic        [TAG_W-1:0] tag;
  job_result_t             result;

  modport src(output valid, input ready, output tag, output result);
  modport dst(input valid, output ready, input tag, input result);
  modport mon(input valid, input ready, input tag, input result);
endinterface : amp_done_if
