// amp_seg_lim_chk: checker bound to amp_seg, written from the segment unit page ("Split and
// issue", lane limit): per job slot, the lanes whose contexts hold a segment of the slot are at
// most the slot's lane limit r; a segment start goes to a lane that already holds the job or
// while the job holds fewer than r lanes. Covers: a job holding exactly its limit of lanes with
// a limit below NUM_CLANES, a start to a lane that holds the job already.
module amp_seg_lim_chk #(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned JOB_SLOTS  = 8,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned LIM_W      = $clog2(NUM_CLANES + 1)
) (
  input logic                                         clk_i,
  input logic                                         rst_ni,
  input logic [NUM_CLANES-1:0][      1:0]             ctx_valid,
  input logic [NUM_CLANES-1:0][      1:0][SLOT_W-1:0] ctx_slot,
  input logic [ JOB_SLOTS-1:0][LIM_W-1:0]             slot_lim,
  input logic [NUM_CLANES-1:0]                        lane_start,
  input logic [    SLOT_W-1:0]                        start_slot
);
  logic [JOB_SLOTS-1:0][NUM_CLANES-1:0] holds;
  logic [JOB_SLOTS-1:0][LIM_W-1:0] held;

  always_comb begin
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      held[s] = '0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        holds[s][l] = (ctx_valid[l][0] && ctx_slot[l][0] == SLOT_W'(s)) ||
            (ctx_valid[l][1] && ctx_slot[l][1] == SLOT_W'(s));
        held[s] = held[s] + LIM_W'(holds[s][l]);
      end
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_lane_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[s] <= slot_lim[s]);

    c_at_limit :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      held[s] == slot_lim[s] && slot_lim[s] < LIM_W'(NUM_CLANES) && held[s] != '0);
  end

  a_start_in_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_start != '0 |-> ((holds[start_slot] & lane_start) != '0) ||
        (held[start_slot] < slot_lim[start_slot]));

  c_start_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (holds[start_slot] & lane_start) != '0);
endmodule : amp_seg_lim_chk
