// amp_nl_sram_1p: simulation model of an ASAP7 fake single-port SRAM macro, for the netlist
// tests of the synthesized bring-up configuration (the macro modules of dv/netlist instantiate
// it with their size). Pins as the macros' Liberty and LEF give them: clk, ce_in, we_in,
// addr_in, wd_in, rd_out; enables active high, no write mask.
// Latency: one cycle. On a rising clk edge with ce_in high, we_in high writes wd_in to addr_in,
// we_in low reads addr_in to rd_out. rd_out holds between reads (a write leaves it unchanged),
// as the RAM wrapper amp_ram_1p takes it to. The array starts unknown, as the macro does.
module amp_nl_sram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [ WIDTH-1:0] wd_in,
  output logic [ WIDTH-1:0] rd_out
);
  if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_param_check
    $error("amp_nl_sram_1p: DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end
endmodule : amp_nl_sram_1p
