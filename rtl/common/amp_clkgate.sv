// amp_clkgate: integrated clock gate wrapper. clk_o = clk_i while (en_i | test_en_i) as sampled
// during the low phase of clk_i (latch-based, glitch free). test_en_i forces the clock on for
// scan. Behavioral model; synthesis maps it to the ASAP7 ICG cell. The latch is intended.
module amp_clkgate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);
  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;
endmodule : amp_clkgate
