// amp_enc_halt: block-boundary halt of one encoder (amp_halt_if, modport unit; register map,
// "Halt, step and debug reads"). hold_o tells the sequencer not to start a block: high while
// halt is high, the sequencer is at a block boundary (bnd_i: its next token beat would start a
// block) and no step is pending. A step pulse sets a one-block credit, used by the next block
// start (blk_start_i) and dropped when halt falls. stopped (a flop) is high in the cycle after
// one in which the sequencer was idle without taking a segment, or held at a boundary it does
// not leave (bnd_stay_i), with halt high and no step pending or arriving; so it falls in the
// cycle after a step pulse. No handshake; hold_o is combinational from flops and halt.
module amp_enc_halt (
  input  logic            clk_i,
  input  logic            rst_ni,
  // Halt and step from the debug unit, stopped to it
         amp_halt_if.unit halt,
  // Sequencer state
  input  logic            idle_i,       // no segment: waits for a command
  input  logic            seg_fire_i,   // a segment command is taken in this cycle
  input  logic            bnd_i,        // at a block boundary
  input  logic            bnd_stay_i,   // at a block boundary and stays there this cycle
  input  logic            blk_start_i,  // a block starts in this cycle
  output logic            hold_o        // start no block
);
  logic step_q;  // one block may start although halt is high
  logic stopped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
    end else if (!halt.halt || blk_start_i) begin
      step_q <= 1'b0;
    end else if (halt.step) begin
      step_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b1;
    end else begin
      stopped_q <= (idle_i && !seg_fire_i) || (bnd_stay_i && halt.halt && !step_q && !halt.step);
    end
  end

  assign hold_o = halt.halt && bnd_i && !step_q;
  assign halt.stopped = stopped_q;
endmodule : amp_enc_halt
