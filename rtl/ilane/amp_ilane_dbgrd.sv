// amp_ilane_dbgrd: debug reads of the inflate lane's history (register map, "Halt, step and
// debug reads", target IHIST). Index i returns the 8 bytes at history address 8i (byte 8i in
// bits 7:0): bytes 0..7 of history row i / 2 for an even index, 8..15 for an odd one. A request
// is served through the row RAMs' own read port (the copy engine's debug read) only while
// allow_i (the lane is stopped or idle, its copy engine empty) and the index is below 4,096;
// otherwise the response has rsp_err and no read happens.
// Handshake: req_ready is always high; the response (rsp_valid pulse, data or error) follows
// one cycle after the request, so at most one request is outstanding.
module amp_ilane_dbgrd
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Debug read port from the debug and performance unit
         amp_dbgrd_if.unit              dbg,
  // The history may be read now
  input  logic                          allow_i,
  // History bank reads
  output logic                          hist_req_o,
  output logic             [HROW_W-1:0] hist_row_o,
  input  logic             [LANE_W-1:0] hist_data_i
);
  localparam int unsigned IDX_N = IHIST_BYTES / 8;  // 8-byte words of the history

  logic fire;
  logic ok;
  logic rsp_valid_q;
  logic rsp_err_q;
  logic half_q;

  assign dbg.req_ready = 1'b1;
  assign fire          = dbg.req_valid;
  assign ok            = allow_i & (dbg.req_addr < DBG_ADDR_W'(IDX_N));
  assign hist_req_o    = fire & ok;
  assign hist_row_o    = dbg.req_addr[1+:HROW_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= fire;
      rsp_err_q   <= fire & ~ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      half_q <= dbg.req_addr[0];
    end
  end

  assign dbg.rsp_valid = rsp_valid_q;
  assign dbg.rsp_err   = rsp_err_q;
  assign dbg.rsp_data  = rsp_err_q ? '0 : (half_q ? hist_data_i[64+:64] : hist_data_i[0+:64]);
endmodule : amp_ilane_dbgrd
