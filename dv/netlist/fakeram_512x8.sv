// fakeram_512x8: simulation model of the ASAP7 fake SRAM macro of that name (512 x 8 bits,
// one port), for the netlist tests; the behaviour is that of amp_nl_sram_1p.
// Latency: one cycle (read data on rd_out after the clk edge).
module fakeram_512x8 (
  input  logic       clk,      // clock
  input  logic       ce_in,    // access enable
  input  logic       we_in,    // write (high) or read (low)
  input  logic [8:0] addr_in,  // word address
  input  logic [7:0] wd_in,    // write data
  output logic [7:0] rd_out    // read data, held between reads
);
  amp_nl_sram_1p #(
    .DEPTH(512),
    .WIDTH(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule : fakeram_512x8
