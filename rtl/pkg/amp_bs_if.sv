// amp_bs_if: byte stream (valid/ready). nbytes valid bytes from byte 0; last ends the stream.
// Every beat but the last is full unless the producer's specification says otherwise.
interface amp_bs_if #(
  parameter int unsigned DATA_BYTES = 8
) (
  input logic clk_i
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);

  logic                    valid;
  logic                    ready;
  logic [DATA_BYTES*8-1:0] data;
  logic [       CNT_W-1:0] nbytes;
  logic                    last;

  modport src(output valid, input ready, output data, output nbytes, output last);
  modport dst(input valid, output ready, input data, input nbytes, input last);
  modport mon(input valid, input ready, input data, input nbytes, input last);
endinterface : amp_bs_if
