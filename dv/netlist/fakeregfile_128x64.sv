// fakeregfile_128x64: simulation model of the ASAP7 fake register-file macro of the same name
// (128 words of 64 bits, one read and one write port), for the netlist tests; the behaviour is
// that of amp_nl_rf_1r1w.
// Latency: one cycle (read data on rdata_out after the rclk edge).
module fakeregfile_128x64 (
  // Read port
  input  logic        rclk,       // read clock
  input  logic        ren_in,     // read enable
  input  logic [ 6:0] raddr_in,   // read address
  output logic [63:0] rdata_out,  // read data, held between reads
  // Write port
  input  logic        wclk,       // write clock
  input  logic        wen_in,     // write enable
  input  logic [ 6:0] waddr_in,   // write address
  input  logic [63:0] wdata_in,   // write data
  input  logic [63:0] wmask_in    // write mask, one bit per data bit
);
  amp_nl_rf_1r1w #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule : fakeregfile_128x64
