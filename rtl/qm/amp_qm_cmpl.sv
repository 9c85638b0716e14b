// amp_qm_cmpl: completion engine of the queue manager.
// Record pipeline S, R, O, D (one register stage each, several records of a queue in flight):
// S picks (round robin) a record candidate of the cache (rec_cand_i) while R is empty; R reads
// the meta and result RAMs while O is empty (their outputs then stay valid until O opens); O
// opens a 64-byte stream on cmpl_wr while D is empty; D sends the record (cmpl_t, end_cycle =
// cycle of the open handshake) in full beats. Record status (in open order): an error of an
// entry that is not flushed reports RECORD_WR; the entry waits for its MSI when the queue's
// MSI_ENABLE and the descriptor's flag_irq are set (good record, entry not flushed), else it
// is finished. MSI pipeline M1, M2, M3: M1 reads the MSI RAM (register reads have priority)
// while M1 and M2 are empty, M2 captures address and data and opens a 4-byte stream on msi_wr
// while M3 is empty, M3 sends the data; the MSI of a flushed entry is skipped at the request
// queue. Retire (one per cycle): an entry finished by a status while the oldest of its queue,
// else a finished entry that has become the oldest (ENT_FIN) or a flushed one waiting or done,
// is freed; one finished without error advances QHEAD past it. Latency: selection to
// open_valid 2 cycles; record status to retire 0 cycles, to MSI open_valid 3 cycles.
// Throughput: one record per 1 + CMPL_BYTES / DATA_BYTES cycles, one MSI per 3 cycles.
module amp_qm_cmpl
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned NENT       = DCACHE_ENTRIES
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic        [   CYCLE_W-1:0]             cycle_i,
  // Cache: candidates and entry fields
  input  logic        [      NENT-1:0]             rec_cand_i,
  input  logic        [      NENT-1:0]             flush_cand_i,
  input  logic        [      NENT-1:0][QIDX_W-1:0] ent_queue_i,
  input  logic        [      NENT-1:0][ PTR_W-1:0] ent_index_i,
  input  logic        [      NENT-1:0]             ent_irq_i,
  input  logic        [      NENT-1:0]             ent_local_i,
  input  logic        [      NENT-1:0][       7:0] ent_err_i,
  input  logic        [      NENT-1:0]             ent_cancel_i,
  input  logic        [      NENT-1:0]             ent_flush_i,
  input  logic        [      NENT-1:0][       3:0] ent_opcode_i,
  input  logic        [      NENT-1:0][       7:0] ent_ilane_i,
  input  logic        [      NENT-1:0]             fin_cand_i,
  input  logic        [      NENT-1:0]             ent_oldest_i,
  input  logic        [      NENT-1:0]             ent_adv_i,
  // Cache: state changes
  output logic                                     rec_take_o,
  output logic        [     TAG_W-1:0]             rec_take_tag_o,
  output logic                                     msi_wait_o,
  output logic        [     TAG_W-1:0]             msi_wait_tag_o,
  output logic                                     fin_rs_o,
  output logic        [     TAG_W-1:0]             fin_rs_tag_o,
  output logic                                     fin_rs_err_o,
  output logic                                     fin_ms_o,
  output logic        [     TAG_W-1:0]             fin_ms_tag_o,
  output logic                                     fin_ms_err_o,
  output logic                                     fin_skip_o,
  output logic        [     TAG_W-1:0]             fin_skip_tag_o,
  output logic                                     retire_o,
  output logic        [     TAG_W-1:0]             retire_tag_o,
  // Cache: meta and result RAM read
  output logic                                     meta_re_o,
  output logic        [     TAG_W-1:0]             meta_raddr_o,
  input  logic        [   CYCLE_W-1:0]             meta_start_i,
  input  logic        [AXI_ADDR_W-1:0]             meta_cmpl_addr_i,
  input  logic        [          31:0]             meta_job_id_i,
  input  job_result_t                              res_rdata_i,
  // Queue state: MSI enables, MSI RAM read, errors, QHEAD advance
  input  logic        [NUM_QUEUES-1:0]             msien_i,
  output logic                                     msi_re_o,
  output logic        [    QIDX_W-1:0]             msi_q_o,
  input  logic                                     msi_gnt_i,
  input  logic        [AXI_ADDR_W-1:0]             msi_addr_i,
  input  logic        [          31:0]             msi_data_i,
  output logic                                     cerr_o,
  output logic        [    QIDX_W-1:0]             cerr_q_o,
  output logic        [     TAG_W-1:0]             cerr_tag_o,
  output qerr_e                                    cerr_cause_o,
  output logic                                     adv_o,
  output logic        [    QIDX_W-1:0]             adv_q_o,
  output logic        [     PTR_W-1:0]             adv_idx_o,
  // Write DMA ports
         amp_wr_if.wr                              cmpl_wr,
         amp_wr_if.wr                              msi_wr,
  // Debug: record as issued (pulse the cycle after the open handshake)
  output logic                                     rec_evt_o,
  output logic        [     TAG_W-1:0]             rec_tag_o,
  output cmpl_t                                    rec_o,
  output logic        [           3:0]             rec_opcode_o,
  output logic        [           7:0]             rec_ilane_o
);
  localparam int unsigned DATA_W = DATA_BYTES * 8;
  localparam int unsigned CMPL_BEATS = CMPL_BYTES / DATA_BYTES;
  localparam int unsigned BEAT_W = (CMPL_BEATS > 1) ? $clog2(CMPL_BEATS) : 1;
  localparam int unsigned NB_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned MSI_BYTES = 4;
  localparam int unsigned FIFO_LVL_W = $clog2(NENT + 1);

  // Parameter checks at elaboration
  if (DATA_BYTES != 16 && DATA_BYTES != 32 && DATA_BYTES != 64) begin : g_check_data_bytes
    $error("amp_qm_cmpl: DATA_BYTES must be 16, 32 or 64");
  end

  // Record pipeline (stage valid bits and tags; the data register is rec_o)
  logic                   r_valid_q;
  logic  [     TAG_W-1:0] r_tag_q;
  logic                   r_move;
  logic                   o_valid_q;
  logic  [     TAG_W-1:0] o_tag_q;
  logic                   d_valid_q;
  logic  [      NENT-1:0] rec_req;
  logic  [      NENT-1:0] rec_gnt;
  logic  [     TAG_W-1:0] rec_gnt_idx;
  logic                   rec_gnt_valid;
  logic  [    BEAT_W-1:0] rec_beat_q;
  cmpl_t                  rec_record;
  logic                   rec_open_fire;
  logic                   rec_dat_fire;
  logic                   rec_beat_last;
  // Record status
  logic                   rs_valid;
  logic  [     TAG_W-1:0] rs_tag;
  logic                   rs_push_ready;
  logic  [FIFO_LVL_W-1:0] rs_level;
  logic                   rs_fire;
  logic  [    QIDX_W-1:0] rs_q;
  logic                   rs_needs_msi;
  // MSI requests and engine
  logic                   mq_valid;
  logic  [     TAG_W-1:0] mq_tag;
  logic                   mq_push_ready;
  logic  [FIFO_LVL_W-1:0] mq_level;
  logic                   mq_pop;
  logic                   m1_valid_q;
  logic  [     TAG_W-1:0] m1_tag_q;
  logic                   m2_valid_q;
  logic  [     TAG_W-1:0] m2_tag_q;
  logic  [AXI_ADDR_W-1:0] msi_addr_q;
  logic  [          31:0] msi_data_q;
  logic                   m3_valid_q;
  logic  [          31:0] m3_data_q;
  logic                   msi_open_fire;
  logic                   msi_dat_fire;
  logic                   mq_skip;
  // MSI status
  logic                   ms_valid;
  logic  [     TAG_W-1:0] ms_tag;
  logic                   ms_push_ready;
  logic  [FIFO_LVL_W-1:0] ms_level;
  logic                   ms_fire;
  // Retire
  logic                   rs_retire;
  logic                   ms_retire;
  logic  [      NENT-1:0] ret_cand;
  logic  [     TAG_W-1:0] ret_tag;

  // ---------------------------------------------------------------------------------------------
  // Record pipeline. Every stage condition comes from the stage valid flops, not from the port's
  // ready, so no combinational path runs from the write DMA to the selection or the RAM reads.
  // With ready ports the stages keep one record per 1 + CMPL_BEATS cycles on cmpl_wr: O is
  // refilled while D sends, and opens in the cycle after D's last beat.
  // ---------------------------------------------------------------------------------------------
  assign rec_req = r_valid_q ? '0 : rec_cand_i;

  amp_rr_arb #(
    .N(NENT)
  ) u_rec_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rec_req),
    .advance_i  (rec_gnt_valid),
    .gnt_o      (rec_gnt),
    .gnt_idx_o  (rec_gnt_idx),
    .gnt_valid_o(rec_gnt_valid)
  );

  // S: the selected entry goes to ENT_REC (the record's issue) and enters R.
  assign rec_take_o = rec_gnt_valid;
  assign rec_take_tag_o = rec_gnt_idx;

  // R: the RAMs are read only when the entry moves to O, so their outputs hold while O waits
  // for its open (the record pipeline is their only reader).
  assign r_move = r_valid_q & ~o_valid_q;
  assign meta_re_o = r_move;
  assign meta_raddr_o = r_tag_q;

  // O: open while D is empty; D: the beats of the data register.
  assign rec_open_fire = cmpl_wr.open_valid & cmpl_wr.open_ready;
  assign rec_dat_fire = cmpl_wr.dat_valid & cmpl_wr.dat_ready;
  assign rec_beat_last = (rec_beat_q == BEAT_W'(CMPL_BEATS - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_valid_q  <= 1'b0;
      o_valid_q  <= 1'b0;
      d_valid_q  <= 1'b0;
      rec_beat_q <= '0;
    end else begin
      if (rec_gnt_valid) begin
        r_valid_q <= 1'b1;
      end else if (r_move) begin
        r_valid_q <= 1'b0;
      end
      if (r_move) begin
        o_valid_q <= 1'b1;
      end else if (rec_open_fire) begin
        o_valid_q <= 1'b0;
      end
      if (rec_open_fire) begin
        d_valid_q <= 1'b1;
      end else if (rec_dat_fire && rec_beat_last) begin
        d_valid_q <= 1'b0;
      end
      if (rec_open_fire) begin
        rec_beat_q <= '0;
      end else if (rec_dat_fire) begin
        rec_beat_q <= rec_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_gnt_valid) begin
      r_tag_q <= rec_gnt_idx;
    end
    if (r_move) begin
      o_tag_q <= r_tag_q;
    end
  end

  // The record, from the RAM outputs (stable: the record engine is their only reader) and the
  // entry flops; the end cycle is the cycle of the open handshake.
  always_comb begin
    rec_record = '0;
    rec_record.hdr.done = 1'b1;
    rec_record.hdr.qid = 8'(ent_queue_i[o_tag_q]);
    if (ent_cancel_i[o_tag_q]) begin
      rec_record.hdr.status = ST_ABORTED;
      rec_record.hdr.err = ERR_ABORTED;
    end else if (ent_local_i[o_tag_q]) begin
      rec_record.hdr.status = (ent_err_i[o_tag_q] != ERR_NONE) ? ST_INVALID_DESC : ST_OK;
      rec_record.hdr.err = ent_err_i[o_tag_q];
    end else begin
      rec_record.hdr.status = res_rdata_i.status;
      rec_record.hdr.err = res_rdata_i.err;
      rec_record.bytes_consumed = res_rdata_i.bytes_consumed;
      rec_record.bytes_produced = res_rdata_i.bytes_produced;
      rec_record.checksum = res_rdata_i.checksum;
      rec_record.err_bit_offset = res_rdata_i.err_bit_offset;
    end
    rec_record.job_id = meta_job_id_i;
    rec_record.desc_index = RING_IDX_W'(ent_index_i[o_tag_q]);
    rec_record.start_cycle = meta_start_i;
    rec_record.end_cycle = cycle_i;
  end

  always_ff @(posedge clk_i) begin
    if (rec_open_fire) begin
      rec_o <= rec_record;
      rec_tag_o <= o_tag_q;
      rec_opcode_o <= ent_opcode_i[o_tag_q];
      rec_ilane_o <= ent_local_i[o_tag_q] ? 8'hFF : ent_ilane_i[o_tag_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_evt_o <= 1'b0;
    end else begin
      rec_evt_o <= rec_open_fire;
    end
  end

  assign cmpl_wr.open_valid = o_valid_q & ~d_valid_q;
  assign cmpl_wr.open_addr  = meta_cmpl_addr_i;
  assign cmpl_wr.open_cap   = LEN_W'(CMPL_BYTES);
  assign cmpl_wr.open_tag   = o_tag_q;
  assign cmpl_wr.dat_valid  = d_valid_q;
  assign cmpl_wr.dat_data   = rec_o[32'(rec_beat_q)*DATA_W+:DATA_W];
  assign cmpl_wr.dat_nbytes = NB_W'(DATA_BYTES);
  assign cmpl_wr.dat_last   = rec_beat_last;

  // ---------------------------------------------------------------------------------------------
  // Record status
  // ---------------------------------------------------------------------------------------------
  amp_fifo_sync #(
    .WIDTH(TAG_W),
    .DEPTH(NENT)
  ) u_rec_sts_q (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rec_open_fire),
    .push_ready_o(rs_push_ready),
    .push_data_i (o_tag_q),
    .pop_valid_o (rs_valid),
    .pop_ready_i (rs_fire),
    .pop_data_o  (rs_tag),
    .level_o     (rs_level)
  );

  // One status per cycle (an MSI status first): one queue error report and one retirement.
  assign cmpl_wr.sts_ready = ~msi_wr.sts_valid;
  assign rs_fire = cmpl_wr.sts_valid & cmpl_wr.sts_ready;
  assign rs_q = ent_queue_i[rs_tag];
  assign rs_needs_msi = msien_i[rs_q] & ent_irq_i[rs_tag] & ~cmpl_wr.sts_err & ~ent_flush_i[rs_tag];
  assign msi_wait_o = rs_fire & rs_needs_msi;
  assign msi_wait_tag_o = rs_tag;
  // An entry that is the oldest of its queue retires at its status; a later one waits.
  assign rs_retire = rs_fire & ~rs_needs_msi & ent_oldest_i[rs_tag];
  assign fin_rs_o = rs_fire & ~rs_needs_msi & ~ent_oldest_i[rs_tag];
  assign fin_rs_tag_o = rs_tag;
  assign fin_rs_err_o = cmpl_wr.sts_err;

  // ---------------------------------------------------------------------------------------------
  // MSI requests and engine
  // ---------------------------------------------------------------------------------------------
  amp_fifo_sync #(
    .WIDTH(TAG_W),
    .DEPTH(NENT)
  ) u_msi_req_q (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(msi_wait_o),
    .push_ready_o(mq_push_ready),
    .push_data_i (rs_tag),
    .pop_valid_o (mq_valid),
    .pop_ready_i (mq_pop),
    .pop_data_o  (mq_tag),
    .level_o     (mq_level)
  );

  // The MSI of an entry flushed after its record status (a record or MSI of an earlier job of
  // the queue failed) is not written: it is popped at the head without a stage.
  // M1: the MSI RAM is read for the head's queue while M1 and M2 are empty, so M2 is free in
  // the next cycle to capture the RAM output (which a register read may replace one cycle
  // later). One MSI per 3 cycles, from flops only.
  assign mq_skip = mq_valid & ent_flush_i[mq_tag];
  assign msi_re_o = mq_valid & ~ent_flush_i[mq_tag] & ~m1_valid_q & ~m2_valid_q;
  assign msi_q_o = ent_queue_i[mq_tag];
  assign mq_pop = (msi_re_o & msi_gnt_i) | mq_skip;
  assign fin_skip_o = mq_skip;
  assign fin_skip_tag_o = mq_tag;

  assign msi_open_fire = msi_wr.open_valid & msi_wr.open_ready;
  assign msi_dat_fire = msi_wr.dat_valid & msi_wr.dat_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= msi_re_o & msi_gnt_i;
      if (m1_valid_q) begin
        m2_valid_q <= 1'b1;
      end else if (msi_open_fire) begin
        m2_valid_q <= 1'b0;
      end
      if (msi_open_fire) begin
        m3_valid_q <= 1'b1;
      end else if (msi_dat_fire) begin
        m3_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (msi_re_o && msi_gnt_i) begin
      m1_tag_q <= mq_tag;
    end
    // M2: the RAM output of the read in the previous cycle.
    if (m1_valid_q) begin
      m2_tag_q   <= m1_tag_q;
      msi_addr_q <= msi_addr_i;
      msi_data_q <= msi_data_i;
    end
    if (msi_open_fire) begin
      m3_data_q <= msi_data_q;
    end
  end

  assign msi_wr.open_valid = m2_valid_q & ~m3_valid_q;
  assign msi_wr.open_addr  = msi_addr_q;
  assign msi_wr.open_cap   = LEN_W'(MSI_BYTES);
  assign msi_wr.open_tag   = m2_tag_q;
  assign msi_wr.dat_valid  = m3_valid_q;
  assign msi_wr.dat_data   = DATA_W'(m3_data_q);
  assign msi_wr.dat_nbytes = NB_W'(MSI_BYTES);
  assign msi_wr.dat_last   = 1'b1;

  amp_fifo_sync #(
    .WIDTH(TAG_W),
    .DEPTH(NENT)
  ) u_msi_sts_q (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(msi_open_fire),
    .push_ready_o(ms_push_ready),
    .push_data_i (m2_tag_q),
    .pop_valid_o (ms_valid),
    .pop_ready_i (ms_fire),
    .pop_data_o  (ms_tag),
    .level_o     (ms_level)
  );

  assign msi_wr.sts_ready = 1'b1;
  assign ms_fire = msi_wr.sts_valid & msi_wr.sts_ready;
  assign ms_retire = ms_fire & ent_oldest_i[ms_tag];
  assign fin_ms_o = ms_fire & ~ent_oldest_i[ms_tag];
  assign fin_ms_tag_o = ms_tag;
  assign fin_ms_err_o = msi_wr.sts_err;

  // ---------------------------------------------------------------------------------------------
  // Queue errors: a failed record or MSI write of an entry that is not flushed (one status per
  // cycle, see the status ports); a flushed entry's queue has already seen an earlier error
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cerr_o = 1'b0;
    cerr_cause_o = QERR_NONE;
    cerr_tag_o = rs_tag;
    if (ms_fire) begin
      cerr_o = msi_wr.sts_err & ~ent_flush_i[ms_tag];
      cerr_cause_o = QERR_MSI_WR;
      cerr_tag_o = ms_tag;
    end else if (rs_fire) begin
      cerr_o = cmpl_wr.sts_err & ~ent_flush_i[rs_tag];
      cerr_cause_o = QERR_RECORD_WR;
    end
  end

  assign cerr_q_o = ent_queue_i[cerr_tag_o];

  // ---------------------------------------------------------------------------------------------
  // Retire (one per cycle): an MSI status or a record status of the oldest entry of its queue,
  // else the lowest finished entry that has become the oldest, or flushed entry waiting or done.
  // QHEAD advances past an entry finished without error and not flushed.
  // ---------------------------------------------------------------------------------------------
  assign ret_cand = fin_cand_i | flush_cand_i;

  always_comb begin
    ret_tag = '0;
    for (int i = NENT - 1; i >= 0; i--) begin
      if (ret_cand[i]) begin
        ret_tag = TAG_W'(i);
      end
    end
  end

  always_comb begin
    retire_o = 1'b0;
    retire_tag_o = ret_tag;
    adv_o = 1'b0;
    if (ms_retire) begin
      retire_o = 1'b1;
      retire_tag_o = ms_tag;
      adv_o = ~msi_wr.sts_err & ~ent_flush_i[ms_tag];
    end else if (rs_retire) begin
      retire_o = 1'b1;
      retire_tag_o = rs_tag;
      adv_o = ~cmpl_wr.sts_err & ~ent_flush_i[rs_tag];
    end else if (ret_cand != '0) begin
      retire_o = 1'b1;
      adv_o = fin_cand_i[ret_tag] & ent_adv_i[ret_tag];
    end
  end

  assign adv_q_o   = ent_queue_i[retire_tag_o];
  assign adv_idx_o = ent_index_i[retire_tag_o];
endmodule : amp_qm_cmpl
