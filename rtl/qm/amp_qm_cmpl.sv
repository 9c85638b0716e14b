// amp_qm_cmpl: completion engine of the queue manager.
// Record engine: picks (round robin) a done entry that is the oldest outstanding job of its
// queue, reads its meta and result RAM words, opens a 64-byte stream on cmpl_wr at the record
// address and sends the record (cmpl_t; end_cycle = cycle of the open handshake) in full beats.
// Record status (in open order): an error frees the entry and reports RECORD_WR; otherwise the
// entry waits for its MSI when the queue's MSI_ENABLE and the descriptor's flag_irq are set, or
// retires. MSI engine: reads the queue's MSI address and data (MSI RAM, shared with register
// reads that have priority), opens a 4-byte stream on msi_wr and sends the data; its status
// retires the entry or reports MSI_WR. Retire (one per cycle): frees the entry and, without an
// error, advances QHEAD past it. Flushed entries retire without a record when no status does.
// Because an entry's successor becomes the oldest only when it retires, one queue has at most
// one record or MSI in flight. Latency: selection to open_valid 2 cycles; record status to
// retire 0 cycles, to MSI open_valid 3 cycles.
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
  // Cache: state changes
  output logic                                     rec_take_o,
  output logic        [     TAG_W-1:0]             rec_take_tag_o,
  output logic                                     msi_wait_o,
  output logic        [     TAG_W-1:0]             msi_wait_tag_o,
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
  output qerr_e                                    cerr_cause_o,
  output logic                                     adv_o,
  output logic        [    QIDX_W-1:0]             adv_q_o,
  output logic        [     PTR_W-1:0]             adv_idx_o,
  // Write DMA ports
         amp_wr_if.wr                              cmpl_wr,
         amp_wr_if.wr                              msi_wr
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

  typedef enum logic [1:0] {
    REC_IDLE,  // select the next record
    REC_READ,  // read the meta and result RAMs
    REC_OPEN,  // open the record stream
    REC_DATA   // send the record beats
  } rec_state_e;

  typedef enum logic [1:0] {
    MSI_IDLE,  // read the MSI RAM for the next request
    MSI_CAPT,  // capture the MSI address and data
    MSI_OPEN,  // open the MSI stream
    MSI_DATA   // send the MSI data
  } msi_state_e;

  // Record engine
  rec_state_e                  rec_state_q;
  rec_state_e                  rec_state_d;
  logic       [      NENT-1:0] rec_req;
  logic       [      NENT-1:0] rec_gnt;
  logic       [     TAG_W-1:0] rec_gnt_idx;
  logic                        rec_gnt_valid;
  logic       [     TAG_W-1:0] rec_tag_q;
  logic       [    BEAT_W-1:0] rec_beat_q;
  logic       [    DATA_W-1:0] rec_buf_q     [CMPL_BEATS];
  cmpl_t                       rec_record;
  logic                        rec_open_fire;
  logic                        rec_dat_fire;
  logic                        rec_beat_last;
  // Record status
  logic                        rs_valid;
  logic       [     TAG_W-1:0] rs_tag;
  logic                        rs_push_ready;
  logic       [FIFO_LVL_W-1:0] rs_level;
  logic                        rs_fire;
  logic       [    QIDX_W-1:0] rs_q;
  logic                        rs_needs_msi;
  // MSI requests and engine
  logic                        mq_valid;
  logic       [     TAG_W-1:0] mq_tag;
  logic                        mq_push_ready;
  logic       [FIFO_LVL_W-1:0] mq_level;
  logic                        mq_pop;
  msi_state_e                  msi_state_q;
  msi_state_e                  msi_state_d;
  logic       [     TAG_W-1:0] msi_tag_q;
  logic       [AXI_ADDR_W-1:0] msi_addr_q;
  logic       [          31:0] msi_data_q;
  logic                        msi_open_fire;
  logic                        msi_dat_fire;
  // MSI status
  logic                        ms_valid;
  logic       [     TAG_W-1:0] ms_tag;
  logic                        ms_push_ready;
  logic       [FIFO_LVL_W-1:0] ms_level;
  logic                        ms_fire;
  // Flush retirement
  logic                        fl_valid;
  logic       [     TAG_W-1:0] fl_tag;
  // Retire
  logic                        ret_adv;

  // ---------------------------------------------------------------------------------------------
  // Record engine
  // ---------------------------------------------------------------------------------------------
  assign rec_req = (rec_state_q == REC_IDLE) ? rec_cand_i : '0;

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

  assign rec_take_o = rec_gnt_valid;
  assign rec_take_tag_o = rec_gnt_idx;
  assign meta_re_o = (rec_state_q == REC_READ);
  assign meta_raddr_o = rec_tag_q;

  assign rec_open_fire = cmpl_wr.open_valid & cmpl_wr.open_ready;
  assign rec_dat_fire = cmpl_wr.dat_valid & cmpl_wr.dat_ready;
  assign rec_beat_last = (rec_beat_q == BEAT_W'(CMPL_BEATS - 1));

  always_comb begin
    rec_state_d = rec_state_q;
    unique case (rec_state_q)
      REC_IDLE: begin
        if (rec_gnt_valid) begin
          rec_state_d = REC_READ;
        end
      end
      REC_READ: rec_state_d = REC_OPEN;
      REC_OPEN: begin
        if (rec_open_fire) begin
          rec_state_d = REC_DATA;
        end
      end
      REC_DATA: begin
        if (rec_dat_fire && rec_beat_last) begin
          rec_state_d = REC_IDLE;
        end
      end
      default:  rec_state_d = REC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_state_q <= REC_IDLE;
      rec_beat_q  <= '0;
    end else begin
      rec_state_q <= rec_state_d;
      if (rec_open_fire) begin
        rec_beat_q <= '0;
      end else if (rec_dat_fire) begin
        rec_beat_q <= rec_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_gnt_valid) begin
      rec_tag_q <= rec_gnt_idx;
    end
  end

  // The record, from the RAM outputs (stable: the record engine is their only reader) and the
  // entry flops; the end cycle is the cycle of the open handshake.
  always_comb begin
    rec_record = '0;
    rec_record.hdr.done = 1'b1;
    rec_record.hdr.qid = 8'(ent_queue_i[rec_tag_q]);
    if (ent_local_i[rec_tag_q]) begin
      rec_record.hdr.status = (ent_err_i[rec_tag_q] != ERR_NONE) ? ST_INVALID_DESC : ST_OK;
      rec_record.hdr.err = ent_err_i[rec_tag_q];
    end else begin
      rec_record.hdr.status = res_rdata_i.status;
      rec_record.hdr.err = res_rdata_i.err;
      rec_record.bytes_consumed = res_rdata_i.bytes_consumed;
      rec_record.bytes_produced = res_rdata_i.bytes_produced;
      rec_record.checksum = res_rdata_i.checksum;
      rec_record.err_bit_offset = res_rdata_i.err_bit_offset;
    end
    rec_record.job_id = meta_job_id_i;
    rec_record.desc_index = RING_IDX_W'(ent_index_i[rec_tag_q]);
    rec_record.start_cycle = meta_start_i;
    rec_record.end_cycle = cycle_i;
  end

  always_ff @(posedge clk_i) begin
    if (rec_open_fire) begin
      for (int unsigned b = 0; b < CMPL_BEATS; b++) begin
        rec_buf_q[b] <= rec_record[b*DATA_W+:DATA_W];
      end
    end
  end

  assign cmpl_wr.open_valid = (rec_state_q == REC_OPEN);
  assign cmpl_wr.open_addr  = meta_cmpl_addr_i;
  assign cmpl_wr.open_cap   = LEN_W'(CMPL_BYTES);
  assign cmpl_wr.open_tag   = rec_tag_q;
  assign cmpl_wr.dat_valid  = (rec_state_q == REC_DATA);
  assign cmpl_wr.dat_data   = rec_buf_q[rec_beat_q];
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
    .push_data_i (rec_tag_q),
    .pop_valid_o (rs_valid),
    .pop_ready_i (rs_fire),
    .pop_data_o  (rs_tag),
    .level_o     (rs_level)
  );

  // An MSI status in the same cycle has the retire port.
  assign cmpl_wr.sts_ready = ~msi_wr.sts_valid;
  assign rs_fire = cmpl_wr.sts_valid & cmpl_wr.sts_ready;
  assign rs_q = ent_queue_i[rs_tag];
  assign rs_needs_msi = msien_i[rs_q] & ent_irq_i[rs_tag] & ~cmpl_wr.sts_err;
  assign msi_wait_o = rs_fire & rs_needs_msi;
  assign msi_wait_tag_o = rs_tag;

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

  assign msi_re_o = (msi_state_q == MSI_IDLE) & mq_valid;
  assign msi_q_o = ent_queue_i[mq_tag];
  assign mq_pop = msi_re_o & msi_gnt_i;

  assign msi_open_fire = msi_wr.open_valid & msi_wr.open_ready;
  assign msi_dat_fire = msi_wr.dat_valid & msi_wr.dat_ready;

  always_comb begin
    msi_state_d = msi_state_q;
    unique case (msi_state_q)
      MSI_IDLE: begin
        if (mq_pop) begin
          msi_state_d = MSI_CAPT;
        end
      end
      MSI_CAPT: msi_state_d = MSI_OPEN;
      MSI_OPEN: begin
        if (msi_open_fire) begin
          msi_state_d = MSI_DATA;
        end
      end
      MSI_DATA: begin
        if (msi_dat_fire) begin
          msi_state_d = MSI_IDLE;
        end
      end
      default:  msi_state_d = MSI_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_state_q <= MSI_IDLE;
    end else begin
      msi_state_q <= msi_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mq_pop) begin
      msi_tag_q <= mq_tag;
    end
    // The MSI RAM output is captured in the cycle after the granted read: a register read may
    // replace it from the next cycle on.
    if (msi_state_q == MSI_CAPT) begin
      msi_addr_q <= msi_addr_i;
      msi_data_q <= msi_data_i;
    end
  end

  assign msi_wr.open_valid = (msi_state_q == MSI_OPEN);
  assign msi_wr.open_addr  = msi_addr_q;
  assign msi_wr.open_cap   = LEN_W'(MSI_BYTES);
  assign msi_wr.open_tag   = msi_tag_q;
  assign msi_wr.dat_valid  = (msi_state_q == MSI_DATA);
  assign msi_wr.dat_data   = DATA_W'(msi_data_q);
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
    .push_data_i (msi_tag_q),
    .pop_valid_o (ms_valid),
    .pop_ready_i (ms_fire),
    .pop_data_o  (ms_tag),
    .level_o     (ms_level)
  );

  assign msi_wr.sts_ready = 1'b1;
  assign ms_fire = msi_wr.sts_valid & msi_wr.sts_ready;

  // ---------------------------------------------------------------------------------------------
  // Flush retirement: lowest flushed entry that is the oldest of its queue
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    fl_tag = '0;
    for (int i = NENT - 1; i >= 0; i--) begin
      if (flush_cand_i[i]) begin
        fl_tag = TAG_W'(i);
      end
    end
  end

  assign fl_valid = (flush_cand_i != '0) & ~msi_wr.sts_valid & ~cmpl_wr.sts_valid;

  // ---------------------------------------------------------------------------------------------
  // Retire: MSI status, record status, flush, in this priority
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    retire_o = 1'b0;
    retire_tag_o = fl_tag;
    ret_adv = 1'b0;
    cerr_o = 1'b0;
    cerr_cause_o = QERR_NONE;
    if (ms_fire) begin
      retire_o = 1'b1;
      retire_tag_o = ms_tag;
      ret_adv = ~msi_wr.sts_err;
      cerr_o = msi_wr.sts_err;
      cerr_cause_o = QERR_MSI_WR;
    end else if (rs_fire && !rs_needs_msi) begin
      retire_o = 1'b1;
      retire_tag_o = rs_tag;
      ret_adv = ~cmpl_wr.sts_err;
      cerr_o = cmpl_wr.sts_err;
      cerr_cause_o = QERR_RECORD_WR;
    end else if (fl_valid) begin
      retire_o = 1'b1;
      retire_tag_o = fl_tag;
    end
  end

  assign adv_o = retire_o & ret_adv;
  assign adv_q_o = ent_queue_i[retire_tag_o];
  assign adv_idx_o = ent_index_i[retire_tag_o];
  assign cerr_q_o = ent_queue_i[retire_tag_o];
endmodule : amp_qm_cmpl
