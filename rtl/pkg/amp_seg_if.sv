// amp_seg_if: segment command from the segment scheduler to the units of a lane (valid/ready).
interface amp_seg_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic     valid;
  logic     ready;
  seg_cmd_t cmd;

  modport src(output valid, input ready, output cmd);
  modport dst(input valid, output ready, input cmd);
  modport mon(input valid, input ready, input cmd);
endinterface : amp_seg_if
