// amp_seg_feeder: source feeder of one compression lane. On start it issues one read command
// on its read DMA port (none for a zero-length job), takes the returned DATA_BYTES beats into a
// two-entry beat FIFO and, in the same cycle, hands each beat to the checksum engine (request/
// grant), and cuts the FIFO head into CLANE_BYTES beats for the match-search lane: byte 0
// first, every beat full but the stream's last, which has last and 0 to CLANE_BYTES bytes.
// A zero-length job gets one beat with nbytes 0 and last. A read error beat ends the stream
// with a beat of nbytes 0 and last; fin_err_o / fin_resp_o report it with fin_o.
// Handshakes: start valid/ready (ready while idle); rd command valid/ready; rd return taken when
// the FIFO holds fewer than two beats and the checksum engine grants; lane beats valid/ready.
// Latency: a returned beat reaches the lane the cycle after it is taken; one lane beat per
// cycle. fin_o pulses in the cycle the final lane beat is taken. rd.abort is held low.
module amp_seg_feeder
  import amp_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // Start of a job (valid/ready)
  input  logic                            start_valid_i,
  output logic                            start_ready_o,
  input  logic         [  AXI_ADDR_W-1:0] start_addr_i,
  input  logic         [       LEN_W-1:0] start_len_i,
  input  logic         [       TAG_W-1:0] start_tag_i,
  input  logic                            start_gather_i,
  input  logic         [            15:0] start_gather_cnt_i,
  // Read DMA requester port
         amp_rd_if.req                    rd,
  // Byte stream to the match-search lane
         amp_bs_if.src                    bytes_o,
  // Beat copy to the checksum engine (request/grant)
  output logic                            cks_req_o,
  input  logic                            cks_gnt_i,
  output logic         [DATA_BYTES*8-1:0] cks_data_o,
  output logic         [       CNT_W-1:0] cks_nbytes_o,
  output logic                            cks_last_o,
  // End of the stream (one-cycle pulse) and read error
  output logic                            fin_o,
  output logic                            fin_err_o,
  output logic         [             1:0] fin_resp_o
);
  localparam int unsigned SUB_BEATS = DATA_BYTES / CLANE_BYTES;
  localparam int unsigned SUB_W = (SUB_BEATS > 1) ? $clog2(SUB_BEATS) : 1;
  localparam int unsigned LCNT_W = $clog2(CLANE_BYTES + 1);
  localparam int unsigned LCLANE = $clog2(CLANE_BYTES);  // log2 of the lane beat in bytes
  localparam int unsigned LCLANE_BITS = LCLANE + 3;  // log2 of the lane beat in bits
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ENTRY_W = DATA_BYTES * 8 + CNT_W + 1;

  typedef enum logic [2:0] {
    FEED_IDLE  = 3'd0,  // no job
    FEED_CMD   = 3'd1,  // read command presented
    FEED_DATA  = 3'd2,  // taking returned beats until the last
    FEED_ZERO  = 3'd3,  // zero-length job: the empty final beat
    FEED_DRAIN = 3'd4   // final beat in the FIFO; waiting for the lane to take it
  } feed_state_e;

  feed_state_e                    state_q;
  feed_state_e                    state_d;
  logic                           err_q;
  logic        [             1:0] resp_q;
  // Beat FIFO
  logic                           push;
  logic                           push_ready;
  logic        [     ENTRY_W-1:0] push_entry;
  logic                           pop;
  logic                           head_valid;
  logic        [     ENTRY_W-1:0] head_entry;
  logic        [FIFO_LEVEL_W-1:0] level;
  logic                           has_space;
  logic        [DATA_BYTES*8-1:0] head_data;
  logic        [       CNT_W-1:0] head_nbytes;
  logic                           head_last;
  // Width conversion
  logic        [       SUB_W-1:0] sub_q;
  logic        [       CNT_W-1:0] sub_offset;
  logic        [       CNT_W-1:0] sub_remaining;
  logic                           sub_final;
  logic                           lane_fire;
  // Beat offered to the FIFO and the checksum engine
  logic                           offer;
  logic        [       CNT_W-1:0] offer_nbytes;
  logic                           offer_last;
  logic                           rsp_err_beat;
  logic                           rsp_last_beat;
  logic                           unused_rd;
  logic                           unused_push_ready;

  assign unused_rd = rd.idle;
  assign unused_push_ready = push_ready;

  // -------------------------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------------------------
  assign start_ready_o = (state_q == FEED_IDLE);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FEED_IDLE: begin
        if (start_valid_i) begin
          state_d = (start_len_i == '0) ? FEED_ZERO : FEED_CMD;
        end
      end
      FEED_CMD: begin
        if (rd.cmd_ready) begin
          state_d = FEED_DATA;
        end
      end
      FEED_DATA: begin
        if (push && offer_last) begin
          state_d = FEED_DRAIN;
        end
      end
      FEED_ZERO: begin
        if (push) begin
          state_d = FEED_DRAIN;
        end
      end
      FEED_DRAIN: begin
        if (lane_fire && bytes_o.last) begin
          state_d = FEED_IDLE;
        end
      end
      default: begin
        state_d = FEED_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= FEED_IDLE;
      err_q   <= 1'b0;
      resp_q  <= AXI_RESP_OKAY;
    end else begin
      state_q <= state_d;
      if (start_valid_i && start_ready_o) begin
        err_q  <= 1'b0;
        resp_q <= AXI_RESP_OKAY;
      end else if (push && rsp_err_beat) begin
        err_q  <= 1'b1;
        resp_q <= rd.rsp_resp;
      end
    end
  end

  // Read command fields are held in flops while the command is presented.
  logic [AXI_ADDR_W-1:0] cmd_addr_q;
  logic [     LEN_W-1:0] cmd_len_q;
  logic [     TAG_W-1:0] cmd_tag_q;
  logic                  cmd_gather_q;
  logic [          15:0] cmd_gather_cnt_q;

  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      cmd_addr_q       <= start_addr_i;
      cmd_len_q        <= start_len_i;
      cmd_tag_q        <= start_tag_i;
      cmd_gather_q     <= start_gather_i;
      cmd_gather_cnt_q <= start_gather_cnt_i;
    end
  end

  assign rd.cmd_valid = (state_q == FEED_CMD);
  assign rd.cmd_addr = cmd_addr_q;
  assign rd.cmd_len = cmd_len_q;
  assign rd.cmd_tag = cmd_tag_q;
  assign rd.cmd_gather = cmd_gather_q;
  assign rd.cmd_gather_cnt = cmd_gather_cnt_q;
  assign rd.cmd_skip = '0;
  assign rd.abort = 1'b0;

  // -------------------------------------------------------------------------------------------
  // Beats into the FIFO and the checksum engine
  // -------------------------------------------------------------------------------------------
  // The FIFO level is registered, so the DMA's ready does not depend on the lane's ready.
  assign has_space = (level < FIFO_LEVEL_W'(FIFO_DEPTH));
  assign rsp_err_beat = (state_q == FEED_DATA) & rd.rsp_err;
  assign offer = has_space & ((state_q == FEED_DATA) & rd.rsp_valid | (state_q == FEED_ZERO));
  // An error beat carries no data and ends the stream. The return fields count only in
  // FEED_DATA.
  assign offer_nbytes = ((state_q == FEED_DATA) && !rsp_err_beat) ? rd.rsp_nbytes : '0;
  assign rsp_last_beat = (state_q == FEED_DATA) & rd.rsp_last;
  assign offer_last = (state_q == FEED_ZERO) | rsp_last_beat | rsp_err_beat;

  assign cks_req_o = offer;
  assign cks_data_o = rd.rsp_data;
  assign cks_nbytes_o = offer_nbytes;
  assign cks_last_o = offer_last;

  assign push = offer & cks_gnt_i;
  assign rd.rsp_ready = (state_q == FEED_DATA) & has_space & cks_gnt_i;
  assign push_entry = {rd.rsp_data, offer_nbytes, offer_last};

  amp_fifo_sync #(
    .WIDTH(ENTRY_W),
    .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push),
    .push_ready_o(push_ready),
    .push_data_i (push_entry),
    .pop_valid_o (head_valid),
    .pop_ready_i (pop),
    .pop_data_o  (head_entry),
    .level_o     (level)
  );

  assign {head_data, head_nbytes, head_last} = head_entry;

  // -------------------------------------------------------------------------------------------
  // Width conversion: the FIFO head in CLANE_BYTES pieces
  // -------------------------------------------------------------------------------------------
  assign sub_offset = CNT_W'(sub_q) << LCLANE;
  assign sub_remaining = head_nbytes - sub_offset;
  // The last piece of a beat: the last slot, or, on the final beat, the piece that reaches nbytes.
  assign sub_final = head_last ? (sub_remaining <= CNT_W'(CLANE_BYTES))
                               : (sub_q == SUB_W'(SUB_BEATS - 1));

  assign bytes_o.valid = head_valid;
  assign bytes_o.data = head_data[{sub_q, LCLANE_BITS'(0)}+:CLANE_BYTES*8];
  assign bytes_o.nbytes = (sub_remaining >= CNT_W'(CLANE_BYTES)) ? LCNT_W'(CLANE_BYTES)
                                                                   : LCNT_W'(sub_remaining);
  assign bytes_o.last = head_last & sub_final;
  assign lane_fire = head_valid & bytes_o.ready;
  assign pop = lane_fire & sub_final;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sub_q <= '0;
    end else if (pop) begin
      sub_q <= '0;
    end else if (lane_fire) begin
      sub_q <= sub_q + 1'b1;
    end
  end

  assign fin_o      = lane_fire & bytes_o.last;
  assign fin_err_o  = err_q;
  assign fin_resp_o = resp_q;
endmodule : amp_seg_feeder
