// amp_halt_if: block-boundary halt from the debug and performance unit to a lane (encoder of a
// compression lane, inflate lane). While halt is high the lane starts no new block: it stops
// at the next block boundary (after a block's last bit, before the next block's header) and
// raises stopped. A one-cycle step pulse while stopped lets exactly one more block run, then
// the lane stops again. stopped is also high while the lane has no job. halt, step: levels and
// pulses from flops; stopped from a flop of the lane. No other handshake.
interface amp_halt_if (
  input logic clk_i
);
  logic halt;
  logic step;
  logic stopped;

  modport ctl(output halt, output step, input stopped);
  modport unit(input halt, input step, output stopped);
  modport mon(input halt, input step, input stopped);
endinterface : amp_halt_if
