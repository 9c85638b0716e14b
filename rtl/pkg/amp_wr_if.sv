// amp_wr_if: writer port of the write DMA.
// Open (valid/ready): byte address, capacity and job tag of a stream. Data (valid/ready): bytes of
// the open stream packed from byte 0, dat_nbytes of them, any count per beat; dat_last closes the
// stream (a beat with dat_nbytes 0 and dat_last closes an empty stream). Bytes past the capacity
// are accepted and dropped, and dat_full rises once the capacity is reached. Status (valid/ready),
// one per stream in open order, after every B response of the stream has returned (durable):
// bytes written, overflow (the stream passed its capacity) and AXI error with its response.
// A port may open its next stream once the previous one is closed, before its status returns.
interface amp_wr_if
  import amp_pkg::*;
#(
  parameter int unsigned DATA_BYTES = 32
) (
  input logic clk_i
);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);

  // Open
  logic                    open_valid;
  logic                    open_ready;
  logic [  AXI_ADDR_W-1:0] open_addr;
  logic [       LEN_W-1:0] open_cap;
  logic [       TAG_W-1:0] open_tag;
  // Data
  logic                    dat_valid;
  logic                    dat_ready;
  logic [DATA_BYTES*8-1:0] dat_data;
  logic [       CNT_W-1:0] dat_nbytes;
  logic                    dat_last;
  logic                    dat_full;  // capacity reached; further bytes are dropped
  // Status
  logic                    sts_valid;
  logic                    sts_ready;
  logic [       LEN_W-1:0] sts_bytes;  // bytes written (at most the capacity)
  logic                    sts_overflow;  // bytes were dropped at the capacity
  logic                    sts_err;  // a B response was SLVERR or DECERR
  logic [             1:0] sts_resp;  // first failing B response

  modport wr(
      output open_valid,
      input open_ready,
      output open_addr,
      output open_cap,
      output open_tag,
      output dat_valid,
      input dat_ready,
      output dat_data,
      output dat_nbytes,
      output dat_last,
      input dat_full,
      input sts_valid,
      output sts_ready,
      input sts_bytes,
      input sts_overflow,
      input sts_err,
      input sts_resp
  );

  modport dma(
      input open_valid,
      output open_ready,
      input open_addr,
      input open_cap,
      input open_tag,
      input dat_valid,
      output dat_ready,
      input dat_data,
      input dat_nbytes,
      input dat_last,
      output dat_full,
      output sts_valid,
      input sts_ready,
      output sts_bytes,
      output sts_overflow,
      output sts_err,
      output sts_resp
  );

  modport mon(
      input open_valid,
      input open_ready,
      input open_addr,
      input open_cap,
      input open_tag,
      input dat_valid,
      input dat_ready,
      input dat_data,
      input dat_nbytes,
      input dat_last,
      input dat_full,
      input sts_valid,
      input sts_ready,
      input sts_bytes,
      input sts_overflow,
      input sts_err,
      input sts_resp
  );
endinterface : amp_wr_if
