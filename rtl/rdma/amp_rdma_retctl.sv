// amp_rdma_retctl: return control of one read DMA port.
// Holds the port's burst queue (amp_rdma_fifo, one entry per burst or EMPTY end marker, in
// port order) and the head entry with its arrival-table row, registered (refreshed every
// cycle; loaded with the next entry's row when the head retires, so bursts stream back to back).
// Per cycle the head does one of: read beat k when it has arrived (data beats need two free
// output credits; list beats go to the walker and need none); issue an ERR item when beat k is
// the failing beat, then discard the rest of the command and raise the cancel; issue an END or
// ERR item for an EMPTY entry; or, in discard or abort drain, wait for the burst's rlast and
// free its ID without reading. Items go to the shared reorder-buffer arbiter (rreq_o/rgnt_i).
// The fill level of the port's residue is tracked from byte counts alone, which gives each data
// beat its rotate amount and its number of output beats (0, 1 or 2); after a 2-output beat the
// port skips one grant so the merge stage can write the second beat. Output credits count free
// words of the output FIFO, beats in flight deducted. IDs are freed when the last beat is read,
// or, when discarding, once the rlast beat has arrived. abort_i starts the drain (cmd_ready low
// upstream); the drain ends when nothing of the port is left in the queue or the pipeline.
module amp_rdma_retctl
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned DATA_BYTES  = 32,
  parameter  int unsigned OUTSTANDING = 64,
  parameter  int unsigned BURSTS      = 16,                   // this port's share
  localparam int unsigned CREDITS     = RD_OUT_DEPTH + 1,     // output FIFO capacity
  localparam int unsigned CR_W        = $clog2(CREDITS + 1),
  localparam int unsigned BQ_CNT_W    = $clog2(BURSTS + 3)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic abort_i,
  // Burst queue push (grants and EMPTY entries of this port)
  input logic bq_push_i,
  input rd_burst_t bq_entry_i,
  output logic bq_ready_o,
  // Arrival table
  input rd_arrival_t arrival_i[OUTSTANDING],
  // Reorder-buffer item request
  output logic rreq_o,
  output logic rreq_ram_o,
  output logic [AXI_ID_W-1:0] rreq_id_o,
  output logic [RD_BEAT_W-1:0] rreq_beat_o,
  output rd_item_t rreq_item_o,
  input logic rgnt_i,
  // ID release
  output logic free_valid_o,
  output logic [AXI_ID_W-1:0] free_id_o,
  // Pipeline and output FIFO
  input logic list_done_i,  // a list item of this port left at S1
  input logic item_done_i,  // another item of this port left at S3
  input logic out_pop_i,  // a beat was taken from the output FIFO
  input logic pack_busy_i,  // the merge stage writes a second beat
  input logic up_idle_i,  // walker and splitter hold nothing
  // Cancel of a failed command, to the walker and splitter
  output logic cancel_valid_o,
  output logic [RD_SEQ_W-1:0] cancel_seq_o,
  // Status
  output logic drain_o,
  output logic empty_o  // no entry, no item in flight
);
  localparam int unsigned OFF_W = $clog2(DATA_BYTES);
  localparam int unsigned CNT_W = $clog2(DATA_BYTES + 1);
  localparam int unsigned IDX_W = (OUTSTANDING > 1) ? $clog2(OUTSTANDING) : 1;
  localparam int unsigned BQ_DEPTH = BURSTS + 1;
  localparam int unsigned FLY_W = 3;  // items in the shared pipeline: at most 5

  initial begin
    if (BURSTS < 1 || BURSTS > OUTSTANDING) $error("amp_rdma_retctl: BURSTS 1..OUTSTANDING");
  end

  // Burst queue and head
  logic                        bq_head_valid;
  logic        [ BQ_CNT_W-1:0] bq_count;
  rd_burst_t                   bq_head;
  logic                        bq_pop;
  logic                        h0_valid_q;
  rd_burst_t                   h0_q;
  logic        [RD_BEAT_W-1:0] k_q;  // next beat of the head burst
  rd_arrival_t                 g0_q;  // arrival row of the head burst
  // Port state
  logic        [    OFF_W-1:0] fill_q;
  logic        [     CR_W-1:0] cr_q;
  logic                        blocked_q;
  logic                        discard_q;
  logic                        lskip_q;  // drop the rest of a failed list burst
  logic                        drain_q;
  logic                        cancel_valid_q;
  logic        [ RD_SEQ_W-1:0] cancel_seq_q;
  logic        [ RD_SEQ_W-1:0] seq_q;  // command of the head entry
  logic        [    FLY_W-1:0] fly_q;
  // Decisions
  logic                        is_burst;
  logic                        last_beat;
  logic                        drop_mode;
  logic                        beat_ok;
  logic                        beat_err;
  logic                        credit2;
  logic                        act_read;
  logic                        act_err;
  logic                        act_lerr;
  logic                        is_list;
  logic        [ RD_TOT_W-1:0] list_rest;
  logic                        act_tok;
  logic                        act_drop;
  logic                        granted;
  logic                        h0_retire;
  logic                        h0_load;
  logic                        drain_end;
  // Data beat arithmetic
  logic        [    OFF_W-1:0] beat_off;
  logic        [    CNT_W-1:0] beat_end;
  logic        [    CNT_W-1:0] beat_n;
  logic        [ RD_TOT_W-1:0] total;
  logic                        beat_cmd_last;
  logic        [          1:0] outs;
  logic        [    OFF_W-1:0] fill_after;
  logic        [     CR_W-1:0] cr_use;
  rd_item_t                    item;

  // -----------------------------------------------------------------------------------------
  // Burst queue
  // -----------------------------------------------------------------------------------------
  amp_rdma_fifo #(
    .WIDTH($bits(rd_burst_t)),
    .DEPTH(BQ_DEPTH)
  ) u_bq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(bq_push_i),
    .push_ready_o(bq_ready_o),
    .push_data_i (bq_entry_i),
    .head_valid_o(bq_head_valid),
    .head_data_o (bq_head),
    .pop_i       (bq_pop),
    .count_o     (bq_count)
  );

  // -----------------------------------------------------------------------------------------
  // Head decisions
  // -----------------------------------------------------------------------------------------
  assign is_burst = (h0_q.kind != SUB_EMPTY);
  assign last_beat = (k_q == h0_q.beats_m1);
  assign is_list = (h0_q.kind == SUB_LIST);
  assign drop_mode = drain_q | discard_q | lskip_q;
  assign beat_ok = is_burst & ({1'b0, k_q} < g0_q.good);
  assign beat_err = is_burst & g0_q.err & ({1'b0, k_q} == g0_q.good);
  assign credit2 = (cr_q >= CR_W'(2));

  assign act_read = h0_valid_q & ~drop_mode & ~blocked_q & beat_ok &
      ((h0_q.kind == SUB_LIST) | credit2);
  assign act_err = h0_valid_q & ~drop_mode & ~blocked_q & beat_err & ~is_list & credit2;
  // A failing list beat goes to the walker, which ends the walk at that entry in stream order.
  assign act_lerr = h0_valid_q & ~drop_mode & ~blocked_q & beat_err & is_list;
  assign act_tok = h0_valid_q & ~drop_mode & ~blocked_q & ~is_burst & credit2;
  assign act_drop = h0_valid_q & drop_mode & (~is_burst | g0_q.done);

  assign rreq_o = act_read | act_err | act_lerr | act_tok;
  assign rreq_ram_o = act_read;
  assign rreq_id_o = h0_q.id;
  assign rreq_beat_o = k_q;
  assign granted = rgnt_i & rreq_o;

  assign h0_retire = (granted & ((act_read & last_beat) | act_tok)) | act_drop;
  assign h0_load = (~h0_valid_q | h0_retire) & bq_head_valid;
  assign bq_pop = h0_load;

  assign free_valid_o = (granted & act_read & last_beat) | (act_drop & is_burst);
  assign free_id_o = h0_q.id;

  // -----------------------------------------------------------------------------------------
  // Data beat arithmetic: byte range of beat k, fill level and outputs
  // -----------------------------------------------------------------------------------------
  assign beat_off = (k_q == '0) ? h0_q.first_off[OFF_W-1:0] : '0;
  assign beat_end = last_beat ? (CNT_W'(h0_q.last_end_m1[OFF_W-1:0]) + 1'b1) : CNT_W'(DATA_BYTES);
  assign beat_n = beat_end - CNT_W'(beat_off);
  assign total = RD_TOT_W'(fill_q) + RD_TOT_W'(beat_n);
  assign beat_cmd_last = h0_q.cmd_last & last_beat;
  assign fill_after = beat_cmd_last ? '0 : total[OFF_W-1:0];
  // Bytes of a list burst from beat k to its end (list pieces are at most 32 bytes).
  assign list_rest = RD_TOT_W'({(h0_q.beats_m1 - k_q), OFF_W'(0)}) +
      RD_TOT_W'(h0_q.last_end_m1[OFF_W-1:0]) + 1'b1 - RD_TOT_W'(beat_off);

  always_comb begin
    if (beat_cmd_last) begin
      outs = (total > RD_TOT_W'(DATA_BYTES)) ? 2'd2 : 2'd1;
    end else begin
      outs = (total >= RD_TOT_W'(DATA_BYTES)) ? 2'd1 : 2'd0;
    end
  end

  always_comb begin
    item = '0;
    item.seq = seq_q;
    if (act_read && h0_q.kind == SUB_LIST) begin
      item.kind  = ITEM_LIST;
      item.rot   = RD_OFF_W'(beat_off);
      item.total = RD_TOT_W'(beat_n);
    end else if (act_read) begin
      item.kind     = ITEM_BEAT;
      item.rot      = RD_OFF_W'(beat_off - fill_q);
      item.fill     = RD_OFF_W'(fill_q);
      item.total    = total;
      item.cmd_last = beat_cmd_last;
    end else if (act_lerr) begin
      item.kind  = ITEM_LIST;
      item.rot   = RD_OFF_W'(beat_off);
      item.total = list_rest;
      item.resp  = {1'b1, g0_q.resp0};
    end else if (act_err) begin
      item.kind = ITEM_ERR;
      item.resp = {1'b1, g0_q.resp0};
    end else if (h0_q.resp[1]) begin
      item.kind = ITEM_ERR;
      item.resp = h0_q.resp;
    end else begin
      item.kind = ITEM_END;
      item.fill = RD_OFF_W'(fill_q);
    end
  end

  assign rreq_item_o = item;

  always_comb begin
    cr_use = '0;
    if (granted && act_read && h0_q.kind == SUB_DATA) begin
      cr_use = CR_W'(outs);
    end else if (granted && (act_err || act_tok)) begin
      cr_use = CR_W'(1);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Head registers
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      h0_valid_q <= 1'b0;
    end else if (h0_load) begin
      h0_valid_q <= 1'b1;
    end else if (h0_retire) begin
      h0_valid_q <= 1'b0;
    end
  end

  // The row is one cycle old; it only grows while the burst is allocated, so it is safe.
  always_ff @(posedge clk_i) begin
    if (h0_load) begin
      h0_q <= bq_head;
      k_q  <= '0;
      g0_q <= arrival_i[IDX_W'(bq_head.id)];
    end else begin
      g0_q <= arrival_i[IDX_W'(h0_q.id)];
      if (granted && act_read) begin
        k_q <= k_q + 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Port state
  // -----------------------------------------------------------------------------------------
  assign drain_end = drain_q & ~h0_valid_q & ~bq_head_valid & (bq_count == '0) & up_idle_i &
      (fly_q == '0) & ~pack_busy_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (abort_i) begin
      drain_q <= 1'b1;
    end else if (drain_end) begin
      drain_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      fill_q         <= '0;
      cr_q           <= CR_W'(CREDITS);
      blocked_q      <= 1'b0;
      discard_q      <= 1'b0;
      cancel_valid_q <= 1'b0;
      lskip_q        <= 1'b0;
    end else begin
      if (granted && act_lerr) begin
        lskip_q <= 1'b1;
      end else if (act_drop) begin
        lskip_q <= 1'b0;
      end
      blocked_q <= granted & act_read & (h0_q.kind == SUB_DATA) & (outs == 2'd2);
      cr_q <= cr_q - cr_use + CR_W'(out_pop_i);
      if (granted && act_read && h0_q.kind == SUB_DATA) begin
        fill_q <= fill_after;
      end else if (granted && (act_err || act_tok)) begin
        fill_q <= '0;
      end
      if (granted && act_err) begin
        discard_q      <= 1'b1;
        cancel_valid_q <= 1'b1;
      end else if (act_drop && h0_q.cmd_last) begin
        discard_q      <= 1'b0;
        cancel_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted && act_err) begin
      cancel_seq_q <= seq_q;
    end
  end

  // Command sequence of the head: one step per retired cmd_last entry; restarts after a drain,
  // as the walker's does after its flush.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || drain_end) begin
      seq_q <= '0;
    end else if ((granted && act_read && beat_cmd_last) || (granted && act_tok) ||
                 (act_drop && h0_q.cmd_last)) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Items of this port in the shared pipeline
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fly_q <= '0;
    end else begin
      fly_q <= fly_q + FLY_W'(granted) - FLY_W'(list_done_i) - FLY_W'(item_done_i);
    end
  end

  assign cancel_valid_o = cancel_valid_q;
  assign cancel_seq_o = cancel_seq_q;
  assign drain_o = drain_q;
  assign empty_o = ~h0_valid_q & ~bq_head_valid & (bq_count == '0) & (fly_q == '0) & ~pack_busy_i;
endmodule : amp_rdma_retctl
