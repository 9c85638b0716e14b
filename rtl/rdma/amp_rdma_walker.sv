// amp_rdma_walker: command FIFO and gather walker of one read DMA port.
// Takes the port's commands (RD_CMD_DEPTH-entry FIFO) and emits sub-commands to the splitter
// (valid/ready, registered, at most one per cycle). A plain command becomes one DATA
// sub-command (or one EMPTY sub-command when its length is zero). A gather command becomes LIST
// sub-commands (list pieces of up to RD_GATHER_CHUNK entries, issued only when the entry buffer
// has room for them) and one DATA sub-command per non-empty entry; the entry that reaches the
// command's length is cut there and carries cmd_last. cmd_skip: a plain command starts at
// cmd_addr + cmd_skip (added at the FIFO input); a gather walk trims the head entry in its own
// cycle while bytes remain to skip (entries inside the skip are dropped). Errors (unaligned list, list too short,
// entry address above 48 bits, failed list read) and cancelled commands end with one EMPTY
// cmd_last sub-command. List beats return from the reorder buffer in port order, tagged with
// the command sequence number; beats of an older command (read ahead and no longer needed) are
// dropped. A failed list beat becomes one error entry, so the walk ends at it in stream order.
// flush_i (abort) empties the FIFO and the walker at the end of the cycle.
// GATHER = 0 builds the port without the gather walk (no entry buffer, list fetch or skip
// trim): a gather command then ends with one EMPTY SLVERR sub-command, as a malformed list.
module amp_rdma_walker
  import amp_pkg::*;
  import amp_rdma_pkg::*;
#(
  parameter int unsigned DATA_BYTES = 32,
  parameter bit          GATHER     = 1'b1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,
  // Commands from the port
  input  logic                       cmd_valid_i,
  output logic                       cmd_ready_o,
  input  logic    [  AXI_ADDR_W-1:0] cmd_addr_i,
  input  logic    [       LEN_W-1:0] cmd_len_i,
  input  logic                       cmd_gather_i,
  input  logic    [            15:0] cmd_gather_cnt_i,
  input  logic    [       LEN_W-1:0] cmd_skip_i,
  // Sub-commands to the splitter
  output logic                       sub_valid_o,
  input  logic                       sub_ready_i,
  output rd_sub_t                    sub_o,
  // List beats from the reorder buffer
  input  logic                       list_valid_i,
  input  logic    [DATA_BYTES*8-1:0] list_data_i,
  input  logic    [    RD_OFF_W-1:0] list_off_i,        // first byte of the beat's entries
  input  logic    [    RD_TOT_W-1:0] list_n_i,          // bytes of the beat's entries
  input  logic    [    RD_SEQ_W-1:0] list_seq_i,
  input  logic    [             1:0] list_resp_i,       // SLVERR/DECERR: the list read failed
  // Cancel of a failed command (from the return control)
  input  logic                       cancel_valid_i,
  input  logic    [    RD_SEQ_W-1:0] cancel_seq_i,
  // Status
  output logic                       idle_o
);
  localparam int unsigned EPB = DATA_BYTES / GATHER_ENTRY_BYTES;  // list entries per beat
  localparam int unsigned CMD_W = AXI_ADDR_W + LEN_W + 1 + 16 + LEN_W;
  localparam int unsigned LPTR_W = AXI_ADDR_W - 4;  // list pointer in 16-byte units
  localparam int unsigned ENT_PTR_W = $clog2(RD_GATHER_DEPTH);

  typedef enum logic {
    W_IDLE,
    W_GATHER
  } walk_state_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;
    logic                  gather;
    logic [15:0]           gather_cnt;
    logic [LEN_W-1:0]      skip;        // gather: bytes of the entries to skip
  } cmd_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;
    logic                  addr_hi_nz;  // entry address bits 63..48 not zero
    logic                  err;         // the list read of this entry failed
    logic [1:0]            resp;        // ... with this response
  } entry_t;

  initial begin
    if (DATA_BYTES != 16 && DATA_BYTES != 32) $error("amp_rdma_walker: DATA_BYTES 16 or 32");
  end

  // Command FIFO
  cmd_t cmd_push;
  cmd_t cmd_head;
  logic cmd_head_valid;
  logic cmd_pop;
  logic [1:0] cmd_level;

  // Walker state
  walk_state_e state_q;
  logic [RD_SEQ_W-1:0] seq_q;  // current command
  logic [RD_SEQ_W-1:0] seq_next_q;  // next command
  logic [LPTR_W-1:0] list_ptr_q;
  logic [15:0] fetch_left_q;  // list entries not yet fetched
  logic [LEN_W-1:0] bytes_left_q;
  logic [LEN_W-1:0] skip_left_q;  // gather: entry bytes still to skip
  logic [2:0] reserved_q;  // entries fetched, not yet returned
  entry_t ent_q[RD_GATHER_DEPTH];
  logic [ENT_PTR_W-1:0] ent_wr_q;
  logic [ENT_PTR_W-1:0] ent_rd_q;
  logic [2:0] ent_cnt_q;
  logic out_valid_q;
  rd_sub_t out_q;

  // Decisions of this cycle
  logic in_gather;  // a gather walk is running (never without GATHER)
  logic out_free;
  logic start_cmd;  // a command leaves the FIFO
  logic start_gather;  // ... and starts a gather walk
  logic cancelled;
  logic [2:0] space;
  logic [2:0] chunk;
  logic can_fetch;
  logic exhausted;
  entry_t ent_head;
  logic ent_last;  // the head entry reaches the command length
  logic [LEN_W-1:0] ent_take;
  logic [LEN_W-1:0] bytes_rest;
  logic skipping;  // the head entry is trimmed this cycle
  logic trim_drop;  // ... and lies wholly inside the skip
  logic [LEN_W-1:0] trim_skip_rest;  // skip left after a dropped entry
  logic [LEN_W-1:0] trim_len;  // length of the entry from the skip's end
  logic [AXI_ADDR_W-1:0] trim_addr;  // address of the skip's end in the entry
  logic do_trim;  // the head entry is rewritten in place
  logic do_fetch;
  logic do_entry;  // head entry leaves the buffer
  logic do_end;  // the gather walk ends this cycle
  logic out_load;
  rd_sub_t out_next;
  logic list_take;
  logic list_err;
  logic [2:0] list_push;  // entries written for the beat
  logic list_failed_q;  // a list read failed: no more list fetches
  logic [1:0] list_first;  // first entry slot of the beat
  logic [2:0] list_cnt;  // entries in the beat
  gather_entry_t beat_ent[EPB];

  // -----------------------------------------------------------------------------------------
  // Command FIFO (flushed by abort)
  // -----------------------------------------------------------------------------------------
  // A plain command's skip is added here, so the walker's start needs no adder.
  assign cmd_push.addr       = cmd_gather_i ? cmd_addr_i : cmd_addr_i + AXI_ADDR_W'(cmd_skip_i);
  assign cmd_push.len        = cmd_len_i;
  assign cmd_push.gather     = cmd_gather_i;
  assign cmd_push.gather_cnt = GATHER ? cmd_gather_cnt_i : '0;
  assign cmd_push.skip       = (GATHER && cmd_gather_i) ? cmd_skip_i : '0;

  amp_fifo_sync #(
    .WIDTH(CMD_W),
    .DEPTH(RD_CMD_DEPTH)
  ) u_cmd_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni & ~flush_i),
    .push_valid_i(cmd_valid_i),
    .push_ready_o(cmd_ready_o),
    .push_data_i (cmd_push),
    .pop_valid_o (cmd_head_valid),
    .pop_ready_i (cmd_pop),
    .pop_data_o  (cmd_head),
    .level_o     (cmd_level)
  );

  // -----------------------------------------------------------------------------------------
  // Decisions
  // -----------------------------------------------------------------------------------------
  // Without GATHER every decision of the walk is a constant, so its registers fall away.
  assign in_gather = GATHER && (state_q == W_GATHER);
  assign out_free = ~out_valid_q | sub_ready_i;
  assign start_cmd = (state_q == W_IDLE) & cmd_head_valid & out_free;
  assign start_gather = GATHER & start_cmd & cmd_head.gather & (cmd_head.len != '0) &
      (cmd_head.addr[3:0] == 4'd0) & (cmd_head.gather_cnt != '0);
  assign cmd_pop = start_cmd;

  assign cancelled = cancel_valid_i & (cancel_seq_i == seq_q);
  assign space = 3'(RD_GATHER_DEPTH) - ent_cnt_q - reserved_q;
  assign chunk = (fetch_left_q >= 16'(RD_GATHER_CHUNK)) ? 3'(RD_GATHER_CHUNK) : 3'd1;
  assign can_fetch = (fetch_left_q != '0) & (space >= chunk) & ~list_failed_q;
  assign exhausted = (fetch_left_q == '0) & (ent_cnt_q == '0) & (reserved_q == '0);
  assign ent_head = ent_q[ent_rd_q];
  // Compare and subtract in parallel (one 32-bit carry chain each, not in series).
  assign ent_last = (ent_head.len >= bytes_left_q);
  assign ent_take = ent_last ? bytes_left_q : ent_head.len;
  assign bytes_rest = bytes_left_q - ent_head.len;  // used only when not ent_last
  // Skip: compare, both subtractions and the address add in parallel from registers.
  assign skipping = (skip_left_q != '0);
  assign trim_drop = (ent_head.len <= skip_left_q);
  assign trim_skip_rest = skip_left_q - ent_head.len;
  assign trim_len = ent_head.len - skip_left_q;
  assign trim_addr = ent_head.addr + AXI_ADDR_W'(skip_left_q);

  // One sub-command per cycle; cancel first, then list prefetch, then entries, then the end.
  always_comb begin
    do_fetch = 1'b0;
    do_entry = 1'b0;
    do_trim = 1'b0;
    do_end = 1'b0;
    out_load = 1'b0;
    out_next = '0;
    out_next.seq = seq_q;
    out_next.cmd_last = 1'b1;
    out_next.kind = SUB_EMPTY;
    out_next.resp = AXI_RESP_OKAY;
    if (start_cmd) begin
      out_next.seq  = seq_next_q;
      out_next.addr = cmd_head.addr;
      out_next.len  = cmd_head.len;
      if (cmd_head.len == '0) begin
        out_load = 1'b1;
      end else if (!cmd_head.gather) begin
        out_load = 1'b1;
        out_next.kind = SUB_DATA;
      end else if (!start_gather) begin
        out_load = 1'b1;
        out_next.resp = AXI_RESP_SLVERR;
      end
    end else if (in_gather && out_free) begin
      if (cancelled) begin
        do_end   = 1'b1;
        out_load = 1'b1;
      end else if (can_fetch) begin
        do_fetch = 1'b1;
        out_load = 1'b1;
        out_next.kind = SUB_LIST;
        out_next.cmd_last = 1'b0;
        out_next.addr = {list_ptr_q, 4'd0};
        out_next.len = LEN_W'(chunk) << 4;
      end else if (ent_cnt_q != '0) begin
        do_entry = 1'b1;
        if (ent_head.err) begin
          do_end = 1'b1;
          out_load = 1'b1;
          out_next.resp = ent_head.resp;
        end else if (ent_head.addr_hi_nz) begin
          do_end = 1'b1;
          out_load = 1'b1;
          out_next.resp = AXI_RESP_DECERR;
        end else if (skipping) begin
          // The entry is dropped (inside the skip) or rewritten to start at the skip's end.
          do_entry = trim_drop;
          do_trim  = ~trim_drop;
        end else if (ent_head.len != '0) begin
          do_end = ent_last;
          out_load = 1'b1;
          out_next.kind = SUB_DATA;
          out_next.cmd_last = ent_last;
          out_next.addr = ent_head.addr;
          out_next.len = ent_take;
        end
      end else if (exhausted) begin
        do_end = 1'b1;
        out_load = 1'b1;
        out_next.resp = AXI_RESP_SLVERR;
      end
    end
  end

  // List beats of the current gather command; entries occupy whole 16-byte slots.
  assign list_take  = list_valid_i & in_gather & (list_seq_i == seq_q);
  assign list_first = 2'(list_off_i >> 4);
  assign list_cnt   = 3'(list_n_i >> 4);
  // A failed list read (the rest of its piece) becomes one error entry in stream order.
  assign list_err   = list_resp_i[1];
  assign list_push  = list_err ? 3'd1 : list_cnt;

  // -----------------------------------------------------------------------------------------
  // Control registers
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      state_q     <= W_IDLE;
      seq_q       <= '0;
      seq_next_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (start_gather) begin
        state_q <= W_GATHER;
      end else if (do_end) begin
        state_q <= W_IDLE;
      end
      if (start_cmd) begin
        seq_q      <= seq_next_q;
        seq_next_q <= seq_next_q + 1'b1;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (sub_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Entry buffer and reservation count; cleared when a walk starts or ends.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      ent_wr_q <= '0;
      ent_rd_q <= '0;
      ent_cnt_q <= '0;
      reserved_q <= '0;
      list_failed_q <= 1'b0;
    end else if (start_gather || do_end) begin
      ent_wr_q <= '0;
      ent_rd_q <= '0;
      ent_cnt_q <= '0;
      reserved_q <= '0;
      list_failed_q <= 1'b0;
    end else begin
      if (list_take) begin
        ent_wr_q <= ent_wr_q + ENT_PTR_W'(list_push);
      end
      if (do_entry) begin
        ent_rd_q <= ent_rd_q + 1'b1;
      end
      if (list_take && list_err) begin
        list_failed_q <= 1'b1;
      end
      ent_cnt_q  <= ent_cnt_q + (list_take ? list_push : 3'd0) - 3'(do_entry);
      reserved_q <= reserved_q + (do_fetch ? chunk : 3'd0) - (list_take ? list_cnt : 3'd0);
    end
  end

  // Walk position (datapath: loaded when a walk starts)
  always_ff @(posedge clk_i) begin
    if (start_gather) begin
      list_ptr_q   <= cmd_head.addr[AXI_ADDR_W-1:4];
      fetch_left_q <= cmd_head.gather_cnt;
      bytes_left_q <= cmd_head.len;
      skip_left_q  <= cmd_head.skip;
    end else begin
      if (do_entry && skipping) begin
        skip_left_q <= trim_skip_rest;
      end else if (do_trim) begin
        skip_left_q <= '0;
      end
      if (do_fetch) begin
        list_ptr_q   <= list_ptr_q + LPTR_W'(chunk);
        fetch_left_q <= fetch_left_q - 16'(chunk);
      end
      if (do_entry && out_load && !ent_last) begin
        bytes_left_q <= bytes_rest;
      end
    end
  end

  // Entry storage: the beat's entries go to consecutive slots from the write pointer.
  always_comb begin
    for (int unsigned s = 0; s < EPB; s++) begin
      beat_ent[s] = list_data_i[128*s+:128];
    end
  end

  // A list beat writes slots from the write pointer, a trim rewrites the head slot; the head
  // slot holds an entry, so it is never one the beat writes in the same cycle.
  always_ff @(posedge clk_i) begin
    if (do_trim) begin
      ent_q[ent_rd_q].addr <= trim_addr;
      ent_q[ent_rd_q].len  <= trim_len;
    end
    if (list_take && list_err) begin
      ent_q[ent_wr_q] <= '{addr: '0, len: '0, addr_hi_nz: 1'b0, err: 1'b1, resp: list_resp_i};
    end else if (list_take) begin
      for (int unsigned s = 0; s < EPB; s++) begin
        if (3'(s) >= 3'(list_first) && 3'(s) < 3'(list_first) + list_cnt) begin
          ent_q[ent_wr_q+ENT_PTR_W'(3'(s)-3'(list_first))] <= '{
              addr: beat_ent[s].addr[AXI_ADDR_W-1:0],
              len: beat_ent[s].len,
              addr_hi_nz: (beat_ent[s].addr[ADDR_W-1:AXI_ADDR_W] != '0),
              err: 1'b0,
              resp: AXI_RESP_OKAY
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= out_next;
    end
  end

  assign sub_valid_o = out_valid_q;
  assign sub_o = out_q;
  assign idle_o = (state_q == W_IDLE) & ~out_valid_q & (cmd_level == '0);
endmodule : amp_rdma_walker
