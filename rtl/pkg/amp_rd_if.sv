// amp_rd_if: read requester port of the read DMA.
// Command: valid/ready; addr, byte length, job tag, gather flag with entry count, and a skip: the
// returned bytes start cmd_skip bytes into the source (plain: at cmd_addr + cmd_skip; gather: that
// far into the concatenation of the list's entries). Commands of one port are served in order. Return: valid/ready byte stream realigned so the first byte of the
// command is in byte 0; every beat but the last of a command is full (DATA_BYTES); the last beat
// has rsp_last. A zero-length command returns one beat with rsp_nbytes 0 and rsp_last.
// An AXI error ends the command with one beat of rsp_err, rsp_resp and rsp_last; its data is not
// valid and the rest of the command is discarded. abort (one-cycle pulse) drops every command of
// the port; idle is high when the port holds no command and no outstanding burst.
interface amp_rd_if
  import amp_pkg::*;
#(
  parameter int unsigned DATA_BYTES = 32
) (
  input logic clk_i
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);

  // Command
  logic                    cmd_valid;
  logic                    cmd_ready;
  logic [  AXI_ADDR_W-1:0] cmd_addr;  // byte address, or gather list address
  logic [       LEN_W-1:0] cmd_len;  // total bytes
  logic [       TAG_W-1:0] cmd_tag;
  logic                    cmd_gather;  // cmd_addr points to a gather list
  logic [            15:0] cmd_gather_cnt;  // gather list entries
  logic [       LEN_W-1:0] cmd_skip;  // source bytes skipped before the first returned byte
  // In-order return
  logic                    rsp_valid;
  logic                    rsp_ready;
  logic [DATA_BYTES*8-1:0] rsp_data;
  logic [       CNT_W-1:0] rsp_nbytes;  // valid bytes, from byte 0
  logic                    rsp_last;
  logic                    rsp_err;
  logic [             1:0] rsp_resp;  // AXI response of the failing beat
  // Abort
  logic                    abort;
  logic                    idle;

  modport req(
      output cmd_valid,
      input cmd_ready,
      output cmd_addr,
      output cmd_len,
      output cmd_tag,
      output cmd_gather,
      output cmd_gather_cnt,
      output cmd_skip,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_nbytes,
      input rsp_last,
      input rsp_err,
      input rsp_resp,
      output abort,
      input idle
  );

  modport dma(
      input cmd_valid,
      output cmd_ready,
      input cmd_addr,
      input cmd_len,
      input cmd_tag,
      input cmd_gather,
      input cmd_gather_cnt,
      input cmd_skip,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_nbytes,
      output rsp_last,
      output rsp_err,
      output rsp_resp,
      input abort,
      output idle
  );

  modport mon(
      input cmd_valid,
      input cmd_ready,
      input cmd_addr,
      input cmd_len,
      input cmd_tag,
      input cmd_gather,
      input cmd_gather_cnt,
      input cmd_skip,
      input rsp_valid,
      input rsp_ready,
      input rsp_data,
      input rsp_nbytes,
      input rsp_last,
      input rsp_err,
      input rsp_resp,
      input abort,
      input idle
  );
endinterface : amp_rd_if
