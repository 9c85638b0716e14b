// amp_rdma_split: command splitter of one read DMA port.
// Takes sub-commands (valid/ready; sub_ready_o is registered) into a one-entry input register,
// where the first and last beat addresses are computed (one 48-bit add), then into the active
// register, from which it offers one burst at a time to the AR arbiter: INCR, full width, from
// the current beat up to the next 8-beat boundary (8 * DATA_BYTES bytes, so never across
// 4 KiB) or the sub-command's last beat. A burst is taken when breq_gnt_i is high; the next one
// is offered in the following cycle. Each burst carries the burst-queue entry the return side
// needs (beats, first valid byte, last valid byte, kind, cmd_last). EMPTY sub-commands are
// pushed to the burst queue directly (epush_*). When the return control cancels the command of
// the active sub-command, the rest of it is dropped and, if it carried cmd_last, replaced by an
// EMPTY cmd_last entry. flush_i (abort) empties the splitter at the end of the cycle.
module amp_rdma_split
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter int unsigned DATA_BYTES = 32
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,
  // Sub-commands from the walker
  input  logic                       sub_valid_i,
  output logic                       sub_ready_o,
  input  rd_sub_t                    sub_i,
  // Cancel of a failed command (from the return control)
  input  logic                       cancel_valid_i,
  input  logic      [  RD_SEQ_W-1:0] cancel_seq_i,
  // Burst request to the AR arbiter
  output logic                       breq_valid_o,
  output logic      [AXI_ADDR_W-1:0] breq_addr_o,
  output rd_burst_t                  breq_entry_o,    // id field unused (filled at issue)
  input  logic                       breq_gnt_i,
  // EMPTY entries to the burst queue
  output logic                       epush_valid_o,
  output rd_burst_t                  epush_entry_o,
  input  logic                       epush_ready_i,
  // Status
  output logic                       idle_o
);
  localparam int unsigned OFF_W = $clog2(DATA_BYTES);
  localparam int unsigned BA_W = AXI_ADDR_W - OFF_W;  // beat address width

  typedef struct packed {
    logic [BA_W-1:0]     first_beat;
    logic [BA_W-1:0]     last_beat;
    logic [OFF_W-1:0]    first_off;
    logic [OFF_W-1:0]    last_end_m1;
    rd_kind_e            kind;
    logic                cmd_last;
    logic [1:0]          resp;
    logic [RD_SEQ_W-1:0] seq;
  } split_cmd_t;

  // Active sub-command: the current beat address replaces the first one.
  typedef struct packed {
    logic [BA_W-1:0]     last_beat;
    logic [OFF_W-1:0]    first_off;
    logic [OFF_W-1:0]    last_end_m1;
    rd_kind_e            kind;
    logic                cmd_last;
    logic [1:0]          resp;
    logic [RD_SEQ_W-1:0] seq;
  } act_cmd_t;

  initial begin
    if (DATA_BYTES != 16 && DATA_BYTES != 32) $error("amp_rdma_split: DATA_BYTES 16 or 32");
  end

  logic                        pend_valid_q;
  split_cmd_t                  pend_q;
  split_cmd_t                  pend_next;
  logic       [AXI_ADDR_W-1:0] end_addr;  // address of the last byte
  logic                        act_valid_q;
  act_cmd_t                    act_q;
  logic       [      BA_W-1:0] cur_beat_q;  // beat address of the next burst
  logic                        first_q;  // next burst is the first of the sub-command
  logic                        act_take;
  logic                        act_done;
  logic                        is_burst;
  logic                        cancelled;
  logic                        same_blk;  // the last beat is in the current 8-beat block
  logic       [ RD_BEAT_W-1:0] beats_m1;
  logic                        drop;  // cancelled, nothing to push

  // Input register: beat addresses of the range [addr, addr + len - 1].
  assign end_addr = sub_i.addr + AXI_ADDR_W'(sub_i.len) - 1'b1;

  always_comb begin
    pend_next.first_beat  = sub_i.addr[AXI_ADDR_W-1:OFF_W];
    pend_next.last_beat   = end_addr[AXI_ADDR_W-1:OFF_W];
    pend_next.first_off   = sub_i.addr[OFF_W-1:0];
    pend_next.last_end_m1 = end_addr[OFF_W-1:0];
    pend_next.kind        = sub_i.kind;
    pend_next.cmd_last    = sub_i.cmd_last;
    pend_next.resp        = sub_i.resp;
    pend_next.seq         = sub_i.seq;
  end

  assign sub_ready_o = ~pend_valid_q;

  // Active sub-command
  assign is_burst = (act_q.kind != SUB_EMPTY);
  assign cancelled = cancel_valid_i & (cancel_seq_i == act_q.seq);
  assign same_blk = (cur_beat_q[BA_W-1:RD_BEAT_W] == act_q.last_beat[BA_W-1:RD_BEAT_W]);
  assign beats_m1 = same_blk ? (act_q.last_beat[RD_BEAT_W-1:0] - cur_beat_q[RD_BEAT_W-1:0]) :
      ~cur_beat_q[RD_BEAT_W-1:0];
  assign drop = act_valid_q & is_burst & cancelled & ~act_q.cmd_last;

  assign breq_valid_o = act_valid_q & is_burst & ~cancelled;
  assign breq_addr_o = {cur_beat_q, OFF_W'(0)};

  always_comb begin
    breq_entry_o             = '0;
    breq_entry_o.beats_m1    = beats_m1;
    breq_entry_o.first_off   = first_q ? RD_OFF_W'(act_q.first_off) : '0;
    breq_entry_o.last_end_m1 = same_blk ? RD_OFF_W'(act_q.last_end_m1) : RD_OFF_W'(DATA_BYTES - 1);
    breq_entry_o.kind        = act_q.kind;
    breq_entry_o.cmd_last    = act_q.cmd_last & same_blk;
    breq_entry_o.resp        = AXI_RESP_OKAY;
  end

  // EMPTY entry: an EMPTY sub-command, or the end of a cancelled command.
  assign epush_valid_o = act_valid_q & (~is_burst | (cancelled & act_q.cmd_last));

  always_comb begin
    epush_entry_o          = '0;
    epush_entry_o.kind     = SUB_EMPTY;
    epush_entry_o.cmd_last = 1'b1;
    epush_entry_o.resp     = is_burst ? AXI_RESP_OKAY : act_q.resp;
  end

  assign act_done = (breq_gnt_i & same_blk) | (epush_valid_o & epush_ready_i) | drop;
  assign act_take = pend_valid_q & (~act_valid_q | act_done);

  // Control registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pend_valid_q <= 1'b0;
      act_valid_q  <= 1'b0;
    end else begin
      if (sub_valid_i && sub_ready_o) begin
        pend_valid_q <= 1'b1;
      end else if (act_take) begin
        pend_valid_q <= 1'b0;
      end
      if (act_take) begin
        act_valid_q <= 1'b1;
      end else if (act_done) begin
        act_valid_q <= 1'b0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (sub_valid_i && sub_ready_o) begin
      pend_q <= pend_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_take) begin
      act_q <= '{
          last_beat: pend_q.last_beat,
          first_off: pend_q.first_off,
          last_end_m1: pend_q.last_end_m1,
          kind: pend_q.kind,
          cmd_last: pend_q.cmd_last,
          resp: pend_q.resp,
          seq: pend_q.seq
      };
      cur_beat_q <= pend_q.first_beat;
      first_q <= 1'b1;
    end else if (breq_gnt_i) begin
      cur_beat_q <= {cur_beat_q[BA_W-1:RD_BEAT_W] + 1'b1, RD_BEAT_W'(0)};
      first_q    <= 1'b0;
    end
  end

  assign idle_o = ~pend_valid_q & ~act_valid_q;
endmodule : amp_rdma_split
