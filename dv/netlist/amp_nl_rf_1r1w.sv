// amp_nl_rf_1r1w: simulation model of an ASAP7 fake register-file macro (one read, one write
// port), for the netlist tests of the synthesized bring-up configuration. Pins as the macro's
// Liberty and LEF give them: rclk, ren_in, raddr_in, rdata_out; wclk, wen_in, waddr_in,
// wdata_in, wmask_in (a bit written where its mask bit is high); enables active high.
// Latency: one cycle. On a rising rclk edge with ren_in high, raddr_in is read to rdata_out,
// which holds between reads; on a rising wclk edge with wen_in high, waddr_in is written. A read
// of the address written on the same edge returns the old data, as the RAM wrapper amp_ram_1r1w
// takes it to. The array starts unknown, as the macro does.
module amp_nl_rf_1r1w #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  // Read port
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [ WIDTH-1:0] rdata_out,
  // Write port
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [ WIDTH-1:0] wdata_in,
  input  logic [ WIDTH-1:0] wmask_in
);
  if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_param_check
    $error("amp_nl_rf_1r1w: DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end
endmodule : amp_nl_rf_1r1w
