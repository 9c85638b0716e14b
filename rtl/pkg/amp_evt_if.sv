// amp_evt_if: event bus from a unit to the debug and performance unit. Each cycle, inc[e] is
// the amount event e advanced in that cycle (0..255). No handshake.
interface amp_evt_if #(
  parameter int unsigned N_EVT = 8
) (
  input logic clk_i
);
  logic [N_EVT-1:0][7:0] inc;

  modport src(output inc);
  modport dst(input inc);
endinterface : amp_evt_if
