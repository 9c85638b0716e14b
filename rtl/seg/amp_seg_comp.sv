// amp_seg_comp: compaction engine of the output placement, shared by the lanes' channels, with
// its own write DMA port (wr, provisional writes) and read DMA port (rd, read-back).
// Provisional writes: a channel offers beats (pv_valid_i, held until pv_ready_o) with the
// address of its next provisional byte; the engine takes one lane at a time (round robin) and
// writes up to CHUNK_BEATS of its beats as one stream at that address (closed by the chunk's
// last beat, or by an empty last beat when the lane stops offering). The statuses return in
// open order; per lane the engine counts its chunks not yet durable and keeps their error.
// Read-back: a channel requests (rb_req_i, level) the read of its provisional bytes; the engine
// takes it once every chunk of that lane is durable, one read-back at a time, issues one read
// command and passes the returned beats to the lane (rb_valid_o/rb_ready_i) until the last.
// Handshakes: valid/ready; rb_gnt_o pulses when a read-back is taken. Latency: a chunk opens two
// cycles after its first beat is offered; a read-back starts the cycle after it is taken.
module amp_seg_comp
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  // Provisional beats of the channels
  input  logic         [  NUM_CLANES-1:0]                   pv_valid_i,
  output logic         [  NUM_CLANES-1:0]                   pv_ready_o,
  input  logic         [  NUM_CLANES-1:0][  AXI_ADDR_W-1:0] pv_addr_i,
  input  logic         [  NUM_CLANES-1:0][       TAG_W-1:0] pv_tag_i,
  input  logic         [  NUM_CLANES-1:0][DATA_BYTES*8-1:0] pv_data_i,
  input  logic         [  NUM_CLANES-1:0][       CNT_W-1:0] pv_nbytes_i,
  // Per lane: a new segment (clears the error), every provisional chunk durable, and an error
  // of any of them with its response
  input  logic         [  NUM_CLANES-1:0]                   pv_clr_i,
  output logic         [  NUM_CLANES-1:0]                   pv_durable_o,
  output logic         [  NUM_CLANES-1:0]                   pv_err_o,
  output logic         [  NUM_CLANES-1:0][             1:0] pv_resp_o,
  // Read-back requests of the channels and the returned beats
  input  logic         [  NUM_CLANES-1:0]                   rb_req_i,
  input  logic         [  NUM_CLANES-1:0][  AXI_ADDR_W-1:0] rb_addr_i,
  input  logic         [  NUM_CLANES-1:0][       LEN_W-1:0] rb_len_i,
  input  logic         [  NUM_CLANES-1:0][       TAG_W-1:0] rb_tag_i,
  output logic         [  NUM_CLANES-1:0]                   rb_gnt_o,
  output logic         [  NUM_CLANES-1:0]                   rb_valid_o,
  input  logic         [  NUM_CLANES-1:0]                   rb_ready_i,
  output logic         [DATA_BYTES*8-1:0]                   rb_data_o,
  output logic         [       CNT_W-1:0]                   rb_nbytes_o,
  output logic                                              rb_last_o,
  output logic                                              rb_err_o,
  output logic         [             1:0]                   rb_resp_o,
  // Write DMA and read DMA ports of the engine
         amp_wr_if.wr                                       wr,
         amp_rd_if.req                                      rd
);
  localparam int unsigned CHUNK_BEATS = 8;
  localparam int unsigned BEAT_W = $clog2(CHUNK_BEATS);
  localparam int unsigned STS_DEPTH = 4;  // chunks whose status is outstanding
  localparam int unsigned STS_LVL_W = $clog2(STS_DEPTH + 1);
  localparam int unsigned OUT_W = 4;  // chunks of one lane not yet durable

  typedef enum logic [1:0] {
    W_IDLE  = 2'd0,  // no chunk
    W_OPEN  = 2'd1,  // chunk stream open presented
    W_DATA  = 2'd2,  // beats of the lane
    W_CLOSE = 2'd3   // empty last beat
  } wr_state_e;

  typedef enum logic [1:0] {
    R_IDLE = 2'd0,  // no read-back
    R_CMD  = 2'd1,  // read command presented
    R_DATA = 2'd2   // returned beats to the lane
  } rd_state_e;

  // -------------------------------------------------------------------------------------------
  // Provisional writes
  // -------------------------------------------------------------------------------------------
  wr_state_e                             w_state_q;
  logic      [    LANE_W-1:0]            w_lane_q;
  logic      [    BEAT_W-1:0]            w_beat_q;
  logic      [AXI_ADDR_W-1:0]            w_addr_q;
  logic      [     TAG_W-1:0]            w_tag_q;
  logic      [NUM_CLANES-1:0]            w_gnt;
  logic      [    LANE_W-1:0]            w_gnt_idx;
  logic                                  w_gnt_valid;
  logic                                  w_take;
  logic                                  w_fire;
  logic                                  w_chunk_end;
  logic                                  sts_push;
  logic                                  sts_push_ready;
  logic                                  sts_pop_valid;
  logic      [    LANE_W-1:0]            sts_lane;
  logic      [ STS_LVL_W-1:0]            sts_level;
  logic                                  sts_fire;
  logic      [NUM_CLANES-1:0][OUT_W-1:0] out_q;
  logic      [NUM_CLANES-1:0]            err_q;
  logic      [NUM_CLANES-1:0][      1:0] resp_q;

  amp_rr_arb #(
    .N(NUM_CLANES)
  ) u_wr_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (pv_valid_i),
    .advance_i  (w_take),
    .gnt_o      (w_gnt),
    .gnt_idx_o  (w_gnt_idx),
    .gnt_valid_o(w_gnt_valid)
  );

  // A chunk starts only when its status has a place in the order FIFO.
  assign w_take = (w_state_q == W_IDLE) & w_gnt_valid & sts_push_ready;
  assign w_fire = wr.dat_valid & wr.dat_ready;
  assign w_chunk_end = (w_beat_q == BEAT_W'(CHUNK_BEATS - 1));
  assign sts_push = wr.open_valid & wr.open_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_state_q <= W_IDLE;
    end else begin
      unique case (w_state_q)
        W_IDLE: begin
          if (w_take) begin
            w_state_q <= W_OPEN;
          end
        end
        W_OPEN: begin
          if (wr.open_ready) begin
            w_state_q <= W_DATA;
          end
        end
        W_DATA: begin
          if (w_fire && w_chunk_end) begin
            w_state_q <= W_IDLE;
          end else if (!pv_valid_i[w_lane_q]) begin
            w_state_q <= W_CLOSE;
          end
        end
        W_CLOSE: begin
          if (w_fire) begin
            w_state_q <= W_IDLE;
          end
        end
        default: begin
          w_state_q <= W_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_lane_q <= w_gnt_idx;
      w_addr_q <= pv_addr_i[w_gnt_idx];
      w_tag_q  <= pv_tag_i[w_gnt_idx];
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  assign wr.open_valid = (w_state_q == W_OPEN);
  assign wr.open_addr  = w_addr_q;
  assign wr.open_cap   = LEN_W'(CHUNK_BEATS * DATA_BYTES);
  assign wr.open_tag   = w_tag_q;
  // In W_DATA the lane's beat (held by the lane until taken); in W_CLOSE an empty last beat.
  assign wr.dat_valid  = (w_state_q == W_CLOSE) | ((w_state_q == W_DATA) & pv_valid_i[w_lane_q]);
  assign wr.dat_data   = pv_data_i[w_lane_q];
  assign wr.dat_nbytes = (w_state_q == W_CLOSE) ? '0 : pv_nbytes_i[w_lane_q];
  assign wr.dat_last   = (w_state_q == W_CLOSE) | w_chunk_end;

  always_comb begin
    pv_ready_o = '0;
    if (w_state_q == W_DATA) begin
      pv_ready_o[w_lane_q] = wr.dat_ready;
    end
  end

  // Lane of every open chunk, in open order, for its status.
  amp_fifo_sync #(
    .WIDTH(LANE_W),
    .DEPTH(STS_DEPTH)
  ) u_sts_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(sts_push),
    .push_ready_o(sts_push_ready),
    .push_data_i (w_lane_q),
    .pop_valid_o (sts_pop_valid),
    .pop_ready_i (sts_fire),
    .pop_data_o  (sts_lane),
    .level_o     (sts_level)
  );

  assign wr.sts_ready = sts_pop_valid;
  assign sts_fire = wr.sts_valid & sts_pop_valid;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_lane
    logic opened;
    logic done;

    assign opened = sts_push & (w_lane_q == LANE_W'(l));
    assign done   = sts_fire & (sts_lane == LANE_W'(l));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_q[l] <= '0;
        err_q[l] <= 1'b0;
      end else begin
        out_q[l] <= out_q[l] + OUT_W'(opened) - OUT_W'(done);
        // A new segment clears the lane's error: the channel passes its status only once every
        // chunk of its previous segment was durable.
        if (pv_clr_i[l]) begin
          err_q[l] <= 1'b0;
        end else if (done && (wr.sts_err || wr.sts_overflow)) begin
          err_q[l] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (done && wr.sts_err && !err_q[l]) begin
        resp_q[l] <= wr.sts_resp;
      end else if (done && wr.sts_overflow && !err_q[l]) begin
        resp_q[l] <= AXI_RESP_SLVERR;
      end
    end

    assign pv_durable_o[l] = (out_q[l] == '0);
    assign pv_err_o[l] = err_q[l];
    assign pv_resp_o[l] = resp_q[l];
  end

  // The grant index selects the lane; the status gives no byte count the engine needs.
  logic unused_sts;
  assign unused_sts = ^{w_gnt, sts_level, wr.dat_full, wr.sts_bytes};

  // -------------------------------------------------------------------------------------------
  // Read-back
  // -------------------------------------------------------------------------------------------
  rd_state_e                  r_state_q;
  logic      [    LANE_W-1:0] r_lane_q;
  logic      [AXI_ADDR_W-1:0] r_addr_q;
  logic      [     LEN_W-1:0] r_len_q;
  logic      [     TAG_W-1:0] r_tag_q;
  logic      [NUM_CLANES-1:0] r_req;
  logic      [NUM_CLANES-1:0] r_gnt;
  logic      [    LANE_W-1:0] r_gnt_idx;
  logic                       r_gnt_valid;
  logic                       r_take;
  logic                       r_fire;

  // A lane's read-back waits until its provisional chunks are durable (read after write).
  assign r_req  = rb_req_i & pv_durable_o;
  assign r_take = (r_state_q == R_IDLE) & r_gnt_valid;

  amp_rr_arb #(
    .N(NUM_CLANES)
  ) u_rd_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (r_req),
    .advance_i  (r_take),
    .gnt_o      (r_gnt),
    .gnt_idx_o  (r_gnt_idx),
    .gnt_valid_o(r_gnt_valid)
  );

  assign rb_gnt_o = r_take ? r_gnt : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_state_q <= R_IDLE;
    end else begin
      unique case (r_state_q)
        R_IDLE: begin
          if (r_take) begin
            r_state_q <= R_CMD;
          end
        end
        R_CMD: begin
          if (rd.cmd_ready) begin
            r_state_q <= R_DATA;
          end
        end
        R_DATA: begin
          if (r_fire && rd.rsp_last) begin
            r_state_q <= R_IDLE;
          end
        end
        default: begin
          r_state_q <= R_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_lane_q <= r_gnt_idx;
      r_addr_q <= rb_addr_i[r_gnt_idx];
      r_len_q  <= rb_len_i[r_gnt_idx];
      r_tag_q  <= rb_tag_i[r_gnt_idx];
    end
  end

  assign rd.cmd_valid      = (r_state_q == R_CMD);
  assign rd.cmd_addr       = r_addr_q;
  assign rd.cmd_len        = r_len_q;
  assign rd.cmd_tag        = r_tag_q;
  assign rd.cmd_gather     = 1'b0;
  assign rd.cmd_gather_cnt = '0;
  assign rd.cmd_skip       = '0;
  assign rd.abort          = 1'b0;
  assign rd.rsp_ready      = (r_state_q == R_DATA) & rb_ready_i[r_lane_q];
  assign r_fire            = rd.rsp_valid & rd.rsp_ready;

  always_comb begin
    rb_valid_o = '0;
    if (r_state_q == R_DATA) begin
      rb_valid_o[r_lane_q] = rd.rsp_valid;
    end
  end

  assign rb_data_o   = rd.rsp_data;
  assign rb_nbytes_o = rd.rsp_err ? '0 : rd.rsp_nbytes;
  assign rb_last_o   = rd.rsp_last;
  assign rb_err_o    = rd.rsp_err;
  assign rb_resp_o   = rd.rsp_resp;

  logic unused_rd;
  assign unused_rd = rd.idle;
endmodule : amp_seg_comp
