// amp_dbg_trace: on-chip event trace (register map, "Event trace"). The registered slots of a
// cycle enter an 8-entry queue in slot order (any number per cycle, as far as there is room;
// a slot that finds no room is lost and the LOST flag is set). The queue head is written to
// the ring RAM (TRACE_DEPTH x 64) at WPTR, one entry per cycle, with the LOST bit when the flag
// is set. While armed, the first entry whose trigger-match holds sets TRIGGERED; TRACE_POST
// entries later (clamped to TRACE_DEPTH - 1) capture stops (STOPPED) and the queue is flushed.
// Capture and writes happen only while ENABLE is 1 and STOPPED is 0. ARM clears the queue,
// WPTR, TRIGGERED, STOPPED, WRAPPED and the LOST flag.
// Latency: a slot is in the queue one cycle after slot_valid_i and written to the RAM at the
// earliest the cycle after. rd_req_i returns rd_data_o with rd_valid_o one cycle later.
// Handshakes: none; strobes are one-cycle pulses.
module amp_dbg_trace
  import amp_pkg::*;
#(
  parameter  int unsigned N_SLOTS     = 20,
  parameter  int unsigned TRACE_DEPTH = SRV_TRACE_DEPTH,
  localparam int unsigned PTR_W       = $clog2(TRACE_DEPTH)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // Slots (amp_dbg_tevt)
  input  logic [N_SLOTS-1:0]       slot_valid_i,
  input  logic [N_SLOTS-1:0][31:0] slot_word_i,
  input  logic [N_SLOTS-1:0]       slot_id_match_i,
  input  logic [       31:0]       slot_cycle_i,
  // Configuration
  input  logic                     enable_i,
  input  logic                     arm_i,            // pulse
  input  logic [        1:0]       trig_kind_i,
  input  logic [  QID_W-1:0]       trig_qid_i,
  input  logic [       15:0]       post_i,
  // Status
  output logic                     armed_o,          // armed and not triggered
  output logic                     triggered_o,
  output logic                     stopped_o,
  output logic                     wrapped_o,
  output logic [  PTR_W-1:0]       wptr_o,
  // Entry read
  input  logic                     rd_req_i,
  input  logic [  PTR_W-1:0]       rd_idx_i,
  output logic                     rd_valid_o,
  output logic [       63:0]       rd_data_o
);
  localparam int unsigned Q_DEPTH = 8;
  localparam int unsigned QP_W = $clog2(Q_DEPTH);
  localparam int unsigned QC_W = $clog2(Q_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(N_SLOTS + 1);
  localparam int unsigned LOST_BIT = 27;
  localparam logic [1:0] TRIG_NONE = 2'd0;
  localparam logic [1:0] TRIG_QUEUE = 2'd1;
  localparam logic [1:0] TRIG_JOB_ID = 2'd2;
  localparam logic [1:0] TRIG_ERROR = 2'd3;

  if (TRACE_DEPTH < 16 || TRACE_DEPTH > 4096 || (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0)
  begin : g_check_depth
    $error("amp_dbg_trace: TRACE_DEPTH must be a power of two from 16 to 4096");
  end

  // Queue entry: trigger match, cycle, low word
  typedef struct packed {
    logic        match;
    logic [31:0] cycle;
    logic [31:0] word;
  } qent_t;

  qent_t [Q_DEPTH-1:0]             q_mem_q;
  logic  [   QP_W-1:0]             q_wptr_q;
  logic  [   QP_W-1:0]             q_rptr_q;
  logic  [   QC_W-1:0]             q_cnt_q;
  logic  [N_SLOTS-1:0]             slot_match;
  logic  [N_SLOTS-1:0][RANK_W-1:0] rank;
  logic  [ RANK_W-1:0]             n_valid;
  logic  [   QC_W-1:0]             q_free;
  logic  [   QC_W-1:0]             n_push;
  logic                            capture;
  logic                            lost_evt;
  logic                            pop;
  logic                            flush;
  qent_t                           head;
  logic                            head_trig;
  logic                            lost_q;
  logic                            armed_q;
  logic                            triggered_q;
  logic                            stopped_q;
  logic                            wrapped_q;
  logic  [  PTR_W-1:0]             wptr_q;
  logic  [       15:0]             post_left_q;
  logic  [       15:0]             post_clamp;
  logic                            rd_valid_q;

  // -------------------------------------------------------------------------------------------
  // Trigger rule per slot
  // -------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < N_SLOTS; s++) begin
      unique case (trig_kind_i)
        TRIG_QUEUE: slot_match[s] = (slot_word_i[s][23:18] == trig_qid_i);
        TRIG_JOB_ID: slot_match[s] = slot_id_match_i[s] & (slot_word_i[s][31:28] == TEV_JOB_CACHED);
        TRIG_ERROR: begin
          slot_match[s] = (slot_word_i[s][31:28] == TEV_JOB_DONE) & (slot_word_i[s][7:0] != ST_OK);
        end
        default: slot_match[s] = 1'b0;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Queue write: the slot of rank k goes to position write pointer + k while there is room
  // -------------------------------------------------------------------------------------------
  always_comb begin
    n_valid = '0;
    for (int unsigned s = 0; s < N_SLOTS; s++) begin
      rank[s] = n_valid;
      n_valid = n_valid + RANK_W'(slot_valid_i[s]);
    end
  end

  assign capture    = enable_i & ~stopped_q & ~arm_i;
  assign q_free     = QC_W'(Q_DEPTH) - q_cnt_q;
  assign n_push     = !capture ? '0 : (32'(n_valid) > 32'(q_free)) ? q_free : QC_W'(n_valid);
  assign lost_evt   = capture & (32'(n_valid) > 32'(q_free));

  // Queue read: the head is written to the ring while capture runs.
  assign head       = q_mem_q[q_rptr_q];
  assign pop        = (q_cnt_q != '0) & enable_i & ~stopped_q & ~arm_i;
  assign head_trig  = pop & armed_q & ~triggered_q & (trig_kind_i != TRIG_NONE) & head.match;
  assign post_clamp = (32'(post_i) > TRACE_DEPTH - 1) ? 16'(TRACE_DEPTH - 1) : post_i;

  // The trace stops after the trigger entry and post_clamp more entries.
  logic stop_now;
  assign stop_now = pop & ((head_trig & (post_clamp == '0)) |
                           (triggered_q & (post_left_q == 16'd1)));
  assign flush = arm_i | stop_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_wptr_q <= '0;
      q_rptr_q <= '0;
      q_cnt_q  <= '0;
    end else if (flush) begin
      q_wptr_q <= '0;
      q_rptr_q <= '0;
      q_cnt_q  <= '0;
    end else begin
      q_wptr_q <= q_wptr_q + QP_W'(n_push);
      q_rptr_q <= q_rptr_q + QP_W'(pop);
      q_cnt_q  <= q_cnt_q + n_push - QC_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < Q_DEPTH; p++) begin
      for (int unsigned s = 0; s < N_SLOTS; s++) begin
        if (slot_valid_i[s] && (32'(rank[s]) < 32'(n_push)) &&
            (QP_W'(q_wptr_q + QP_W'(rank[s])) == QP_W'(p))) begin
          q_mem_q[p] <= '{match: slot_match[s], cycle: slot_cycle_i, word: slot_word_i[s]};
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Ring state
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q      <= 1'b0;
      armed_q     <= 1'b0;
      triggered_q <= 1'b0;
      stopped_q   <= 1'b0;
      wrapped_q   <= 1'b0;
      wptr_q      <= '0;
      post_left_q <= '0;
    end else if (arm_i) begin
      lost_q      <= 1'b0;
      armed_q     <= 1'b1;
      triggered_q <= 1'b0;
      stopped_q   <= 1'b0;
      wrapped_q   <= 1'b0;
      wptr_q      <= '0;
      post_left_q <= '0;
    end else begin
      // A loss in the cycle of a pop marks the next entry written.
      if (lost_evt) begin
        lost_q <= 1'b1;
      end else if (pop) begin
        lost_q <= 1'b0;
      end
      if (pop) begin
        wptr_q <= wptr_q + 1'b1;
        if (wptr_q == PTR_W'(TRACE_DEPTH - 1)) begin
          wrapped_q <= 1'b1;
        end
      end
      if (head_trig) begin
        triggered_q <= 1'b1;
        post_left_q <= post_clamp;
      end else if (pop && triggered_q && post_left_q != '0) begin
        post_left_q <= post_left_q - 16'd1;
      end
      if (stop_now) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Ring RAM
  // -------------------------------------------------------------------------------------------
  logic [63:0] ram_wdata;
  assign ram_wdata = {head.cycle, head.word | (32'(lost_q) << LOST_BIT)};

  amp_ram_1r1w #(
    .DEPTH(TRACE_DEPTH),
    .WIDTH(64)
  ) u_ring (
    .clk_i     (clk_i),
    .we_i      (pop),
    .waddr_i   (wptr_q),
    .wdata_i   (ram_wdata),
    .re_i      (rd_req_i),
    .raddr_i   (rd_idx_i),
    .rdata_o   (rd_data_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_req_i;
    end
  end

  assign rd_valid_o  = rd_valid_q;
  assign armed_o     = armed_q & ~triggered_q;
  assign triggered_o = triggered_q;
  assign stopped_o   = stopped_q;
  assign wrapped_o   = wrapped_q;
  assign wptr_o      = wptr_q;
endmodule : amp_dbg_trace
