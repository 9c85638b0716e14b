// amp_dbg_jtrace: job trace records (formats page, "Job trace record"). For every completion
// record the queue manager issues (rec_i, fields valid in that cycle), while enabled, the trace
// record's first 40 bytes are pushed into a 4-entry queue (RAM): the record's fields, its
// opcode and inflate lane from the queue manager, and the compression lane mask kept here per
// tag (cleared at JOB_CACHED, bit l set when lane l takes a segment command of the tag). When
// the queue is full the trace record is dropped and counted (drops_o, JTRACE_DROPS; cleared by
// a JTRACE_SIZE write, saturating). The writer opens a 64-byte stream
// at base + 64 x (head mod 2^size) and sends the record; head increments at the open handshake.
// The queue manager is never held back: its record event is only observed.
// Latency: open_valid 2 cycles after rec_i with an empty queue and an idle writer.
// Handshakes: jtrace_wr open, data and status valid/ready (statuses are accepted and not
// checked).
module amp_dbg_jtrace
  import amp_pkg::*;
#(
  parameter int unsigned NUM_CLANES = SRV_NUM_CLANES,
  parameter int unsigned DATA_BYTES = 32
) (
  input logic clk_i,
  input logic rst_ni,
  // Configuration
  input logic enable_i,
  input logic [AXI_ADDR_W-1:0] base_i,  // 64-byte aligned
  input logic [3:0] size_i,  // log2 of the record count; 0: off
  input logic size_we_i,  // JTRACE_SIZE write: head = 0, drops = 0
  output logic [15:0] head_o,
  output logic [15:0] drops_o,
  // Lane mask per tag
  input logic cached_i,
  input logic [TAG_W-1:0] cached_tag_i,
  input logic [NUM_CLANES-1:0] cstart_take_i,
  input logic [NUM_CLANES-1:0][TAG_W-1:0] cstart_tag_i,
  // Completion record issued (queue manager)
  input logic rec_i,
  input logic [TAG_W-1:0] rec_tag_i,
  input cmpl_t rec_data_i,
  input logic [3:0] rec_opcode_i,
  input logic [7:0] rec_ilane_i,
  // Job trace writer port
  amp_wr_if.wr jtrace_wr
);
  localparam int unsigned REC_BYTES = JTRACE_REC_BYTES;
  localparam int unsigned BEATS = REC_BYTES / DATA_BYTES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);  // amp_wr_if dat_nbytes width
  localparam int unsigned Q_BYTES = 40;  // trace record bytes that can be nonzero
  localparam int unsigned Q_W = Q_BYTES * 8;
  localparam int unsigned Q_DEPTH = 4;
  localparam int unsigned QP_W = $clog2(Q_DEPTH);

  if (DATA_BYTES != 16 && DATA_BYTES != 32) begin : g_check_data
    $error("amp_dbg_jtrace: DATA_BYTES must be 16 or 32");
  end

  typedef enum logic [1:0] {
    JW_IDLE = 2'd0,  // wait for a queued record; read it
    JW_OPEN = 2'd1,  // open the record's stream
    JW_DATA = 2'd2   // send the beats
  } jw_state_e;

  // -------------------------------------------------------------------------------------------
  // Compression lane mask per tag
  // -------------------------------------------------------------------------------------------
  // A tag is cached before any lane takes a segment of it, and cached again only after its
  // record has been issued.
  logic [DCACHE_ENTRIES-1:0][NUM_CLANES-1:0] tag_cmask_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_cmask_q <= '0;
    end else begin
      if (cached_i) begin
        tag_cmask_q[cached_tag_i] <= '0;
      end
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (cstart_take_i[l]) begin
          tag_cmask_q[cstart_tag_i[l]][l] <= 1'b1;
        end
      end
    end
  end

  // Trace record bytes 0..39
  logic [Q_W-1:0] trace_rec;
  always_comb begin
    trace_rec           = '0;
    trace_rec[0*8+:8]   = rec_data_i.hdr.status;
    trace_rec[1*8+:8]   = rec_data_i.hdr.err;
    trace_rec[2*8+:8]   = rec_data_i.hdr.qid;
    trace_rec[3*8+:8]   = 8'(rec_tag_i);
    trace_rec[4*8+:32]  = rec_data_i.job_id;
    trace_rec[8*8+:32]  = rec_data_i.bytes_consumed;
    trace_rec[12*8+:32] = rec_data_i.bytes_produced;
    trace_rec[16*8+:64] = rec_data_i.start_cycle;
    trace_rec[24*8+:64] = rec_data_i.end_cycle;
    trace_rec[32*8+:8]  = 8'(rec_opcode_i);
    trace_rec[33*8+:8]  = 8'(tag_cmask_q[rec_tag_i]);
    trace_rec[34*8+:8]  = rec_ilane_i;
    trace_rec[36*8+:16] = rec_data_i.desc_index;
  end

  // -------------------------------------------------------------------------------------------
  // Record queue (RAM) and drop count
  // -------------------------------------------------------------------------------------------
  logic [QP_W-1:0] q_wptr_q;
  logic [QP_W-1:0] q_rptr_q;
  logic [  QP_W:0] q_cnt_q;
  logic            q_push;
  logic            q_pop;
  logic            q_full;
  logic            q_re;
  logic [ Q_W-1:0] q_rdata;
  logic [    15:0] drops_q;

  assign q_full = (q_cnt_q == (QP_W + 1)'(Q_DEPTH));
  assign q_push = rec_i & enable_i & (size_i != '0) & ~q_full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_wptr_q <= '0;
      q_rptr_q <= '0;
      q_cnt_q  <= '0;
      drops_q  <= '0;
    end else begin
      q_wptr_q <= q_wptr_q + QP_W'(q_push);
      q_rptr_q <= q_rptr_q + QP_W'(q_pop);
      q_cnt_q  <= q_cnt_q + (QP_W + 1)'(q_push) - (QP_W + 1)'(q_pop);
      // JTRACE_DROPS: cleared by a JTRACE_SIZE write (as the head), saturating.
      if (size_we_i) begin
        drops_q <= '0;
      end else if (rec_i && enable_i && (size_i != '0) && q_full && (drops_q != '1)) begin
        drops_q <= drops_q + 16'd1;
      end
    end
  end

  amp_ram_1r1w #(
    .DEPTH(Q_DEPTH),
    .WIDTH(Q_W)
  ) u_queue (
    .clk_i     (clk_i),
    .we_i      (q_push),
    .waddr_i   (q_wptr_q),
    .wdata_i   (trace_rec),
    .re_i      (q_re),
    .raddr_i   (q_rptr_q),
    .rdata_o   (q_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  // -------------------------------------------------------------------------------------------
  // Writer
  // -------------------------------------------------------------------------------------------
  jw_state_e                   jw_state_q;
  jw_state_e                   jw_state_d;
  logic      [     BEAT_W-1:0] out_beat_q;
  logic      [           15:0] head_q;
  logic      [           15:0] ring_idx;
  logic      [ AXI_ADDR_W-1:0] rec_addr;
  logic      [REC_BYTES*8-1:0] rec_image;
  logic                        open_take;
  logic                        dat_take;
  logic                        dat_end;

  // The queue head is read in JW_IDLE; the RAM holds its output until the next read.
  assign q_re      = (jw_state_q == JW_IDLE) & (q_cnt_q != '0);
  assign open_take = (jw_state_q == JW_OPEN) & jtrace_wr.open_ready;
  assign dat_take  = (jw_state_q == JW_DATA) & jtrace_wr.dat_ready;
  assign dat_end   = dat_take & (32'(out_beat_q) == BEATS - 1);
  assign q_pop     = dat_end;
  assign ring_idx  = head_q & ((16'd1 << size_i) - 16'd1);
  assign rec_addr  = base_i + (AXI_ADDR_W'(ring_idx) << 6);
  assign rec_image = (REC_BYTES * 8)'(q_rdata);

  always_comb begin
    jw_state_d = jw_state_q;
    unique case (jw_state_q)
      JW_IDLE: begin
        if (q_re) begin
          jw_state_d = JW_OPEN;
        end
      end
      JW_OPEN: begin
        if (open_take) begin
          jw_state_d = JW_DATA;
        end
      end
      JW_DATA: begin
        if (dat_end) begin
          jw_state_d = JW_IDLE;
        end
      end
      default: begin
        jw_state_d = JW_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jw_state_q <= JW_IDLE;
      out_beat_q <= '0;
      head_q     <= '0;
    end else begin
      jw_state_q <= jw_state_d;
      if (open_take) begin
        out_beat_q <= '0;
      end else if (dat_take) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
      if (size_we_i) begin
        head_q <= '0;
      end else if (open_take) begin
        head_q <= head_q + 16'd1;
      end
    end
  end

  assign jtrace_wr.open_valid = (jw_state_q == JW_OPEN);
  assign jtrace_wr.open_addr = rec_addr;
  assign jtrace_wr.open_cap = LEN_W'(REC_BYTES);
  assign jtrace_wr.open_tag = TAG_W'(q_rdata[3*8+:TAG_W]);
  assign jtrace_wr.dat_valid = (jw_state_q == JW_DATA);
  assign jtrace_wr.dat_data = rec_image[out_beat_q*DATA_BYTES*8+:DATA_BYTES*8];
  assign jtrace_wr.dat_nbytes = CNT_W'(DATA_BYTES);
  assign jtrace_wr.dat_last = (32'(out_beat_q) == BEATS - 1);
  assign jtrace_wr.sts_ready = 1'b1;

  assign head_o = head_q;
  assign drops_o = drops_q;

  logic unused_rec;
  assign unused_rec = ^{rec_data_i.hdr.done, rec_data_i.hdr.rsvd, rec_data_i.rsvd_hi,
                        rec_data_i.err_bit_offset, rec_data_i.rsvd_22, rec_data_i.checksum,
                        jtrace_wr.dat_full, jtrace_wr.sts_valid, jtrace_wr.sts_bytes,
                        jtrace_wr.sts_overflow, jtrace_wr.sts_err, jtrace_wr.sts_resp};
endmodule : amp_dbg_jtrace
