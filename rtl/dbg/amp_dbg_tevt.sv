// amp_dbg_tevt: trace event slots. Turns the job events of one cycle into up to N_SLOTS event
// trace entries in type order (formats page, "Event trace entry"): JOB_CACHED, JOB_DISPATCH
// and JOB_DONE from the queue manager's debug outputs, LANE_START and LANE_DONE from the lane
// handshakes (compression lanes, then inflate lanes), RECORD from the queue manager's issued
// record. The queue of a LANE_START or LANE_DONE entry comes from a tag-to-queue table written
// at JOB_CACHED; the other events carry their queue. The queue manager's pulses come after the
// handshakes they report, so the lane handshakes are delayed first (LANE_DONE 1 cycle,
// LANE_START 1 + NUM_ILANES cycles): a job's entries keep their type order.
// Latency: the slots are registered once more (slot_*_o one cycle after the pulse, with the
// cycle stamp of the pulse cycle). Handshakes: none.
module amp_dbg_tevt
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = SRV_NUM_CLANES,
  parameter  int unsigned NUM_ILANES = SRV_NUM_ILANES,
  localparam int unsigned N_SLOTS    = 4 + 2 * (NUM_CLANES + NUM_ILANES)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic [          31:0]            cycle_i,
  input  logic [          31:0]            trig_id_i,        // TRACE_TRIG_ID
  // Queue manager: descriptor entered the cache
  input  logic                             cached_i,
  input  logic [     TAG_W-1:0]            cached_tag_i,
  input  logic [     QID_W-1:0]            cached_qid_i,
  input  logic [          31:0]            cached_job_id_i,
  // Queue manager: job handed to a unit
  input  logic                             disp_i,
  input  logic [     TAG_W-1:0]            disp_tag_i,
  input  logic [     QID_W-1:0]            disp_qid_i,
  input  logic [           3:0]            disp_opcode_i,
  // Queue manager: a unit's done accepted
  input  logic                             done_i,
  input  logic [     TAG_W-1:0]            done_tag_i,
  input  logic [     QID_W-1:0]            done_qid_i,
  input  logic [           7:0]            done_status_i,
  // Queue manager: completion record issued
  input  logic                             rec_i,
  input  logic [     TAG_W-1:0]            rec_tag_i,
  input  logic [     QID_W-1:0]            rec_qid_i,
  input  logic [           7:0]            rec_status_i,
  // Compression lanes: segment command taken, encoder done taken
  input  logic [NUM_CLANES-1:0]            cstart_i,
  input  logic [NUM_CLANES-1:0][TAG_W-1:0] cstart_tag_i,
  input  logic [NUM_CLANES-1:0]            cend_i,
  input  logic [NUM_CLANES-1:0][TAG_W-1:0] cend_tag_i,
  // Inflate lanes: job taken, done taken
  input  logic [NUM_ILANES-1:0]            istart_i,
  input  logic [NUM_ILANES-1:0][TAG_W-1:0] istart_tag_i,
  input  logic [NUM_ILANES-1:0][QID_W-1:0] istart_qid_i,
  input  logic [NUM_ILANES-1:0]            iend_i,
  input  logic [NUM_ILANES-1:0][TAG_W-1:0] iend_tag_i,
  // Registered slots
  output logic [   N_SLOTS-1:0]            slot_valid_o,
  output logic [   N_SLOTS-1:0][     31:0] slot_word_o,
  output logic [   N_SLOTS-1:0]            slot_id_match_o,
  output logic [          31:0]            slot_cycle_o
);
  localparam int unsigned S_CACHED = 0;
  localparam int unsigned S_DISP = 1;
  localparam int unsigned S_START = 2;  // NUM_CLANES + NUM_ILANES slots
  localparam int unsigned S_LDONE = S_START + NUM_CLANES + NUM_ILANES;
  localparam int unsigned S_JDONE = S_LDONE + NUM_CLANES + NUM_ILANES;
  localparam int unsigned S_REC = S_JDONE + 1;
  localparam int unsigned ILANE_UNIT0 = 4;  // unit field of inflate lane l: 4 + l
  localparam int unsigned INFO_W = 14;

  if (S_REC + 1 != N_SLOTS) begin : g_check_slots
    $error("amp_dbg_tevt: slot count mismatch");
  end

  function automatic logic [31:0] entry(input trace_evt_e typ, input logic [2:0] unit,
                                        input logic [QID_W-1:0] qid, input logic [TAG_W-1:0] tag,
                                        input logic [INFO_W-1:0] info);
    return {typ, 1'b0, unit, qid, tag, info};
  endfunction

  logic [DCACHE_ENTRIES-1:0][QID_W-1:0] tag_qid_q;
  logic [       N_SLOTS-1:0]            valid_d;
  logic [       N_SLOTS-1:0][     31:0] word_d;
  logic [       N_SLOTS-1:0]            id_match_d;
  logic [       N_SLOTS-1:0]            valid_q;
  logic [       N_SLOTS-1:0][     31:0] word_q;
  logic [       N_SLOTS-1:0]            id_match_q;
  logic [              31:0]            cycle_q;

  // Lane handshakes, delayed to line up with the queue manager's pulses. A done pulse comes one
  // cycle after its handshake; a dispatch pulse up to 1 + NUM_ILANES cycles after (the queue
  // manager reports simultaneous dispatches one per cycle), and a lane starts a job at the
  // earliest in its dispatch cycle. So LANE_DONE is delayed one cycle and LANE_START
  // START_DELAY cycles: a job's entries keep their type order.
  localparam int unsigned START_DELAY = 1 + NUM_ILANES;

  logic [START_DELAY-1:0][NUM_CLANES-1:0]            cstart_q;
  logic [START_DELAY-1:0][NUM_CLANES-1:0][TAG_W-1:0] cstart_tag_q;
  logic [START_DELAY-1:0][NUM_ILANES-1:0]            istart_q;
  logic [START_DELAY-1:0][NUM_ILANES-1:0][TAG_W-1:0] istart_tag_q;
  logic [START_DELAY-1:0][NUM_ILANES-1:0][QID_W-1:0] istart_qid_q;
  logic [ NUM_CLANES-1:0]                            cend_q;
  logic [ NUM_CLANES-1:0][     TAG_W-1:0]            cend_tag_q;
  logic [ NUM_ILANES-1:0]                            iend_q;
  logic [ NUM_ILANES-1:0][     TAG_W-1:0]            iend_tag_q;
  logic [ NUM_CLANES-1:0]                            cstart_d;
  logic [ NUM_CLANES-1:0][     TAG_W-1:0]            cstart_tag_d;
  logic [ NUM_ILANES-1:0]                            istart_d;
  logic [ NUM_ILANES-1:0][     TAG_W-1:0]            istart_tag_d;
  logic [ NUM_ILANES-1:0][     QID_W-1:0]            istart_qid_d;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cstart_q <= '0;
      cend_q   <= '0;
      istart_q <= '0;
      iend_q   <= '0;
    end else begin
      cstart_q <= {cstart_q[START_DELAY-2:0], cstart_i};
      istart_q <= {istart_q[START_DELAY-2:0], istart_i};
      cend_q   <= cend_i;
      iend_q   <= iend_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cstart_tag_q <= {cstart_tag_q[START_DELAY-2:0], cstart_tag_i};
    istart_tag_q <= {istart_tag_q[START_DELAY-2:0], istart_tag_i};
    istart_qid_q <= {istart_qid_q[START_DELAY-2:0], istart_qid_i};
    cend_tag_q   <= cend_tag_i;
    iend_tag_q   <= iend_tag_i;
  end

  assign cstart_d     = cstart_q[START_DELAY-1];
  assign cstart_tag_d = cstart_tag_q[START_DELAY-1];
  assign istart_d     = istart_q[START_DELAY-1];
  assign istart_tag_d = istart_tag_q[START_DELAY-1];
  assign istart_qid_d = istart_qid_q[START_DELAY-1];

  // Tag-to-queue table: a tag is cached before any lane starts it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_qid_q <= '0;
    end else if (cached_i) begin
      tag_qid_q[cached_tag_i] <= cached_qid_i;
    end
  end

  // Slots of this cycle's events
  always_comb begin
    valid_d = '0;
    word_d = '0;
    id_match_d = '0;
    valid_d[S_CACHED] = cached_i;
    word_d[S_CACHED] =
        entry(TEV_JOB_CACHED, 3'd0, cached_qid_i, cached_tag_i, cached_job_id_i[INFO_W-1:0]);
    id_match_d[S_CACHED] = (cached_job_id_i == trig_id_i);
    valid_d[S_DISP] = disp_i;
    word_d[S_DISP] = entry(TEV_JOB_DISPATCH, 3'd0, disp_qid_i, disp_tag_i, INFO_W'(disp_opcode_i));
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      valid_d[S_START+l] = cstart_d[l];
      word_d[S_START+l] =
          entry(TEV_LANE_START, 3'(l), tag_qid_q[cstart_tag_d[l]], cstart_tag_d[l], '0);
      valid_d[S_LDONE+l] = cend_q[l];
      word_d[S_LDONE+l] = entry(TEV_LANE_DONE, 3'(l), tag_qid_q[cend_tag_q[l]], cend_tag_q[l], '0);
    end
    for (int unsigned l = 0; l < NUM_ILANES; l++) begin
      valid_d[S_START+NUM_CLANES+l] = istart_d[l];
      word_d[S_START+NUM_CLANES+l] =
          entry(TEV_LANE_START, 3'(ILANE_UNIT0 + l), istart_qid_d[l], istart_tag_d[l], '0);
      valid_d[S_LDONE+NUM_CLANES+l] = iend_q[l];
      word_d[S_LDONE+NUM_CLANES+l] =
          entry(TEV_LANE_DONE, 3'(ILANE_UNIT0 + l), tag_qid_q[iend_tag_q[l]], iend_tag_q[l], '0);
    end
    valid_d[S_JDONE] = done_i;
    word_d[S_JDONE]  = entry(TEV_JOB_DONE, 3'd0, done_qid_i, done_tag_i, INFO_W'(done_status_i));
    valid_d[S_REC]   = rec_i;
    word_d[S_REC]    = entry(TEV_RECORD, 3'd0, rec_qid_i, rec_tag_i, INFO_W'(rec_status_i));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|valid_d) begin
      word_q     <= word_d;
      id_match_q <= id_match_d;
      cycle_q    <= cycle_i;
    end
  end

  assign slot_valid_o    = valid_q;
  assign slot_word_o     = word_q;
  assign slot_id_match_o = id_match_q;
  assign slot_cycle_o    = cycle_q;
endmodule : amp_dbg_tevt
