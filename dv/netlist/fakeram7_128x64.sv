// fakeram7_128x64: simulation model of the ASAP7 fake SRAM macro of that name (128 x 64 bits,
// one port), for the netlist tests; the behaviour is that of amp_nl_sram_1p.
// Latency: one cycle (read data on rd_out after the clk edge).
module fakeram7_128x64 (
  input  logic        clk,      // clock
  input  logic        ce_in,    // access enable
  input  logic        we_in,    // write (high) or read (low)
  input  logic [ 6:0] addr_in,  // word address
  input  logic [63:0] wd_in,    // write data
  output logic [63:0] rd_out    // read data, held between reads
);
  amp_nl_sram_1p #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule : fakeram7_128x64
