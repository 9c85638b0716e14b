// amp_csr_rst_hs: one side of the reset handshake of the register crossing; one instance per
// clock domain. It makes the two halves of amp_cdc_handshake reset together when either domain
// is reset, so that neither half keeps toggle state the other half has lost.
// Four-phase handshake in each direction: the local reset sets req_o, held until the other
// side's acknowledge (its synchronized copy of req_o) is seen high, then req_o falls and the side
// waits until that acknowledge is seen low again. ack_o is this side's synchronized copy of the
// other side's req_o. half_rst_no holds this side's half of the crossing in reset during the
// local reset, until the own handshake has finished, and while the other side requests.
// peer_held_o is high while the other half is held in reset and stays so until it has seen a
// later change of req_o or ack_o: while this side acknowledges the other's request from
// RSTHS_RUN, and in the cycle this side's request is acknowledged. This half's outgoing toggle
// is reset then, and only then, so that the other half never sees the toggle's reset.
// Latency: about 4 local plus 4 remote cycles from the release of the later reset to both halves
// running. All inputs from the other domain pass through amp_cdc_sync.
module amp_csr_rst_hs (
  // Local domain
  input  logic clk_i,
  input  logic rst_ni,
  // Handshake with the other domain
  output logic req_o,
  input  logic peer_req_i,
  output logic ack_o,
  input  logic peer_ack_i,
  // Reset of the local half of the crossing (active low)
  output logic half_rst_no,
  // The other half is held in reset until it sees this side's next change
  output logic peer_held_o
);
  typedef enum logic [1:0] {
    RSTHS_REQ  = 2'd0,  // request the other half's reset; wait for its acknowledge
    RSTHS_DONE = 2'd1,  // request withdrawn; wait for the acknowledge to fall
    RSTHS_RUN  = 2'd2   // normal operation
  } rst_hs_state_e;

  rst_hs_state_e state_q;
  rst_hs_state_e state_d;
  logic          req_q;
  logic          req_d;
  logic          peer_req_sync;
  logic          peer_ack_sync;

  // The copy of the other side's request is the acknowledge sent back. It resets to 1: during the
  // local reset this half is in reset, which is what the acknowledge states.
  amp_cdc_sync #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b1)
  ) u_sync_peer_req (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (peer_req_i),
    .q_o   (peer_req_sync)
  );

  // The acknowledge resets to 0: after its own reset a side must see a fresh acknowledge.
  amp_cdc_sync #(
    .WIDTH      (1),
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_sync_peer_ack (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (peer_ack_i),
    .q_o   (peer_ack_sync)
  );

  // Next state of the own request.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RSTHS_REQ: begin
        if (peer_ack_sync) begin
          state_d = RSTHS_DONE;
        end
      end
      RSTHS_DONE: begin
        if (!peer_ack_sync) begin
          state_d = RSTHS_RUN;
        end
      end
      RSTHS_RUN: begin
        state_d = RSTHS_RUN;
      end
      default: begin
        state_d = RSTHS_REQ;
      end
    endcase
  end

  // The request goes to the other domain from its own flop (no decoded glitch crosses).
  assign req_d = (state_d == RSTHS_REQ);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= RSTHS_REQ;
      req_q   <= 1'b1;
    end else begin
      state_q <= state_d;
      req_q   <= req_d;
    end
  end

  assign req_o = req_q;
  assign ack_o = peer_req_sync;

  // Only flops and the synchronized local reset feed the half reset.
  assign half_rst_no = rst_ni & (state_q == RSTHS_RUN) & ~peer_req_sync;

  // The other half is held while it requests (it runs again only after it has seen this side's
  // acknowledge fall) and while it acknowledges this side's request (until it has seen req_o
  // fall, which happens at the next edge). In RSTHS_RUN the request copy is a sampled value;
  // during and just after the local reset it is the synchronizer's reset value, so the first
  // term is taken in RSTHS_RUN only. The acknowledge copy resets to 0, so a high value in
  // RSTHS_REQ is a sampled one; a stale acknowledge after a second local reset in RSTHS_DONE
  // finds the outgoing toggle reset already, as this half has not run since.
  assign peer_held_o = ((state_q == RSTHS_RUN) & peer_req_sync) |
                       ((state_q == RSTHS_REQ) & peer_ack_sync);
endmodule : amp_csr_rst_hs
