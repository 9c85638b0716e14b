// amp_seg_next_chk: checker bound to amp_seg, written from the output placement page: per job
// slot, the placement block's next_seg (the lowest segment of the job whose size is not yet
// final) never passes the job's segment count, taken when the slot starts. The count and the
// start are the ones the checksum combine receives; next_seg is the placement block's register.
module amp_seg_next_chk #(
  parameter int unsigned JOB_SLOTS = 4,
  parameter int unsigned CNT_W     = 4
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic [JOB_SLOTS-1:0]            slot_start_i,
  input logic [    CNT_W-1:0]            seg_cnt_i,
  input logic [JOB_SLOTS-1:0][CNT_W-1:0] next_seg_i
);
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    logic             started_q;
    logic [CNT_W-1:0] cnt_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        started_q <= 1'b0;
      end else if (slot_start_i[s]) begin
        started_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_start_i[s]) begin
        cnt_q <= seg_cnt_i;
      end
    end

    a_next_within_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && !slot_start_i[s] |-> next_seg_i[s] <= cnt_q);
  end
endmodule : amp_seg_next_chk
