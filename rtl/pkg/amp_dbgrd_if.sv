// amp_dbgrd_if: debug read port from the debug and performance unit to one RAM of a unit (hash
// table, histogram, code table or history of one lane). The unit serves a request only while
// it is halted (see amp_halt_if) or idle, through the RAM's own port: req_valid/req_ready with
// the entry index req_addr (meaning per target in the register map, "Debug reads"); exactly
// one rsp_valid pulse per accepted request, in order, with rsp_data, or with rsp_err when the
// unit cannot serve it now (busy lane, index out of range). One request outstanding.
interface amp_dbgrd_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic                  req_valid;
  logic                  req_ready;
  logic [DBG_ADDR_W-1:0] req_addr;
  logic                  rsp_valid;
  logic [DBG_DATA_W-1:0] rsp_data;
  logic                  rsp_err;

  modport dbg(
      output req_valid,
      input req_ready,
      output req_addr,
      input rsp_valid,
      input rsp_data,
      input rsp_err
  );
  modport unit(
      input req_valid,
      output req_ready,
      input req_addr,
      output rsp_valid,
      output rsp_data,
      output rsp_err
  );
  modport mon(
      input req_valid,
      input req_ready,
      input req_addr,
      input rsp_valid,
      input rsp_data,
      input rsp_err
  );
endinterface : amp_dbgrd_if
