// amp_qm_abort_chk: checker of the queue manager's job, done, abort and completion ports as
// the top level connects them (passive, bound into amp_top). Written from the abort contract
// (register map, "Abort"; job_abort of amp_top) and the completion rules. A tag is in a unit
// from its job handshake (segment port or an inflate lane) to its done handshake. Checks:
// job handshakes of one cycle carry distinct tags, and a tag is never handed out while it is in
// a unit (each job goes to one port at a time); a done is accepted only for a tag in a unit;
// job_abort[t] rises only for a tag in a unit, stays high until the done of t is accepted, and
// is low when a job of tag t is handed out (a new owner of the tag is never aborted); an MSI
// stream opens only after more record streams have returned their status than MSI streams
// were opened (each MSI after its own record's B responses). Reset and time 0 disable them.
module amp_qm_abort_chk
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_ILANES = 2,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned NPORT      = 1 + NUM_ILANES
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // Queue manager to units
  input logic       [NENT-1:0] job_abort,
        amp_job_if             cjob,
        amp_done_if            cdone,
        amp_job_if             ijob     [NUM_ILANES],
        amp_done_if            idone    [NUM_ILANES],
  // Completion record and MSI writer ports
        amp_wr_if              cmpl_wr,
        amp_wr_if              msi_wr
);
  // Random initial values are sampled once at time 0, before any reset: nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  logic [NPORT-1:0] job_fire;
  logic [NPORT-1:0][TAG_W-1:0] job_tag;
  logic [NPORT-1:0] done_fire;
  logic [NPORT-1:0][TAG_W-1:0] done_tag;

  assign job_fire[0]  = cjob.valid && cjob.ready;
  assign job_tag[0]   = cjob.tag;
  assign done_fire[0] = cdone.valid && cdone.ready;
  assign done_tag[0]  = cdone.tag;
  for (genvar l = 0; l < NUM_ILANES; l++) begin : g_il
    assign job_fire[1+l]  = ijob[l].valid && ijob[l].ready;
    assign job_tag[1+l]   = ijob[l].tag;
    assign done_fire[1+l] = idone[l].valid && idone[l].ready;
    assign done_tag[1+l]  = idone[l].tag;
  end

  // Per tag: handed out this cycle, done accepted this cycle.
  logic [NENT-1:0] give;
  logic [NENT-1:0] take;
  logic [NENT-1:0] in_unit_q;

  always_comb begin
    give = '0;
    take = '0;
    for (int p = 0; p < NPORT; p++) begin
      if (job_fire[p]) begin
        give[job_tag[p]] = 1'b1;
      end
      if (done_fire[p]) begin
        take[done_tag[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_unit_q <= '0;
    end else begin
      in_unit_q <= (in_unit_q | give) & ~take;
    end
  end

  // Record statuses returned and MSI streams opened, as running counts.
  int unsigned rec_sts_q;
  int unsigned msi_open_q;
  logic rec_sts_fire;
  logic msi_open_fire;

  assign rec_sts_fire  = cmpl_wr.sts_valid && cmpl_wr.sts_ready;
  assign msi_open_fire = msi_wr.open_valid && msi_wr.open_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_sts_q  <= 0;
      msi_open_q <= 0;
    end else begin
      if (rec_sts_fire) begin
        rec_sts_q <= rec_sts_q + 1;
      end
      if (msi_open_fire) begin
        msi_open_q <= msi_open_q + 1;
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    for (genvar p2 = p + 1; p2 < NPORT; p2++) begin : g_other
      a_tags_distinct :
      assert property (@(posedge clk_i) disable iff (chk_off)
                       job_fire[p] && job_fire[p2] |-> job_tag[p] != job_tag[p2]);
    end
    a_give_free :
    assert property (@(posedge clk_i) disable iff (chk_off) job_fire[p] |-> !in_unit_q[job_tag[p]]);
    a_take_owned :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     done_fire[p] |-> in_unit_q[done_tag[p]]);
    a_abort_low_at_give :
    assert property (@(posedge clk_i) disable iff (chk_off) job_fire[p] |-> !job_abort[job_tag[p]]);
  end

  for (genvar t = 0; t < NENT; t++) begin : g_tag
    a_abort_rise_in_unit :
    assert property (@(posedge clk_i) disable iff (chk_off) $rose(job_abort[t]) |-> in_unit_q[t]);
    a_abort_hold :
    assert property (@(posedge clk_i) disable iff (chk_off)
                     job_abort[t] && in_unit_q[t] && !take[t] |=> job_abort[t]);
    c_abort_done :
    cover property (@(posedge clk_i) disable iff (chk_off) job_abort[t] && take[t]);
  end

  a_msi_after_record :
  assert property (@(posedge clk_i) disable iff (chk_off) msi_open_fire |-> msi_open_q < rec_sts_q);
endmodule : amp_qm_abort_chk
