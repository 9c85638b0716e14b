// amp_qm_dispatch_chk: bound checker of the dispatch (amp_qm_dispatch), passive.
// Checks: the entry arbiter's grant is one-hot or zero; a port register is loaded only when it is
// empty and was reserved; every port handshake marks exactly one entry running, and no two ports
// hand over the same entry in one cycle; every requesting queue that the QoS pick holds out (the
// queue in P3, the queue taken in the previous cycle) is busy for the reload rule.
module amp_qm_dispatch_chk
  import amp_pkg::*;
#(
  parameter int unsigned NPORT = 3,
  parameter int unsigned NUM_QUEUES = 64,
  localparam int unsigned NENT = DCACHE_ENTRIES,
  localparam int unsigned PORT_W = $clog2(NPORT)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [      NENT-1:0] arb_gnt,
  input logic [NUM_QUEUES-1:0] qreq,
  input logic [NUM_QUEUES-1:0] hold,
  input logic [NUM_QUEUES-1:0] busy,
  input logic                  d2_valid,
  input logic [    PORT_W-1:0] d2_port,
  input logic [     NPORT-1:0] slot_valid,
  input logic [     NPORT-1:0] slot_pend,
  input logic [     NPORT-1:0] slot_fire,
  input logic [      NENT-1:0] run
);
  a_arb_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt));
  a_load_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d2_valid |-> !slot_valid[d2_port] && slot_pend[d2_port]);
  a_held_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (qreq & hold & ~busy) == '0);
  a_run_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(run) == $countones(slot_fire));
endmodule : amp_qm_dispatch_chk
