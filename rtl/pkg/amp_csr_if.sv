// amp_csr_if: core-side register access bus from the register file to a unit's register window.
// Request valid/ready with write enable, byte address (full 16-bit AXI4-Lite address), data and
// strobes; the target answers every accepted request with one rsp_valid pulse, in order, with
// read data and rsp_err (SLVERR). The register file keeps at most one request outstanding.
interface amp_csr_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic                  req_valid;
  logic                  req_ready;
  logic                  req_we;
  logic [CSR_ADDR_W-1:0] req_addr;
  logic [CSR_DATA_W-1:0] req_wdata;
  logic [CSR_STRB_W-1:0] req_wstrb;
  logic                  rsp_valid;
  logic [CSR_DATA_W-1:0] rsp_rdata;
  logic                  rsp_err;

  modport host(
      output req_valid,
      input req_ready,
      output req_we,
      output req_addr,
      output req_wdata,
      output req_wstrb,
      input rsp_valid,
      input rsp_rdata,
      input rsp_err
  );

  modport target(
      input req_valid,
      output req_ready,
      input req_we,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      output rsp_valid,
      output rsp_rdata,
      output rsp_err
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_we,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      input rsp_valid,
      input rsp_rdata,
      input rsp_err
  );
endinterface : amp_csr_if
