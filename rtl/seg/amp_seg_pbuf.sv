// amp_seg_pbuf: prime buffer of the segment unit (segment unit page, "Prime forwarding").
// ENT_N entries, each an amp_ram_1p of WORDS words of DATA_BYTES, hold the forwarded range of a
// boundary: written by the writer lane from its P2 beats, read by the reader lane for its tail.
// Open: one per cycle, the lowest-indexed requesting lane first, answered in the same cycle; a
// reader row of any feeder with the open's key (slot, k) and a free entry (lowest index) give an
// allocation, the row is decided forwarded with the entry and the writer writes it. Writes are
// registered and go into word wcnt one cycle after the beat; a read of the entry's reader waits
// while a write takes the port. An entry is free the cycle after its writer's end and its
// reader's end have both been reported (and no write is in flight).
// Handshakes: open_req_i/open_ack_o; rd_req_i/rd_gnt_o per word, rd_data_o the next cycle.
// Latency: an allocation takes effect the cycle after the open; a word is readable two cycles
// after its beat was taken.
module amp_seg_pbuf
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = 4,
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned JOB_SLOTS  = 8,
  parameter  int unsigned ENT_N      = NUM_CLANES,
  parameter  int unsigned WORDS      = 256,
  localparam int unsigned SLOT_W     = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1,
  localparam int unsigned ENT_W      = (ENT_N > 1) ? $clog2(ENT_N) : 1,
  localparam int unsigned LANE_W     = (NUM_CLANES > 1) ? $clog2(NUM_CLANES) : 1,
  localparam int unsigned WADDR_W    = $clog2(WORDS),
  localparam int unsigned WCNT_W     = $clog2(WORDS + 1),
  localparam int unsigned DW         = DATA_BYTES * 8,
  localparam int unsigned ROW_N      = 2 * NUM_CLANES
) (
  input logic clk_i,
  input logic rst_ni,
  // Reader rows of the feeders (context c of lane l is row 2 * l + c)
  input logic [NUM_CLANES-1:0][1:0] row_open_i,
  input logic [NUM_CLANES-1:0][1:0][SLOT_W-1:0] row_slot_i,
  input logic [NUM_CLANES-1:0][1:0][SEG_IDX_W-1:0] row_seg_i,
  output logic [NUM_CLANES-1:0][1:0] row_fwd_o,  // decided forwarded (pulse)
  output logic [ENT_W-1:0] row_ent_o,  // with this entry
  // Opens of the writers (key: slot and the boundary's k)
  input logic [NUM_CLANES-1:0] open_req_i,
  input logic [NUM_CLANES-1:0][SLOT_W-1:0] open_slot_i,
  input logic [NUM_CLANES-1:0][SEG_IDX_W-1:0] open_seg_i,
  output logic [NUM_CLANES-1:0] open_ack_o,
  output logic open_hit_o,  // the acked open writes
  // Writers: P2 beats and the end of the writer's part
  input logic [NUM_CLANES-1:0] wr_valid_i,
  input logic [NUM_CLANES-1:0][DW-1:0] wr_data_i,
  input logic [NUM_CLANES-1:0] wr_end_i,
  input logic [NUM_CLANES-1:0] wr_end_err_i,
  input logic [NUM_CLANES-1:0][1:0] wr_end_resp_i,
  // Readers: word reads of their entry, its write state, the end of the reader's part
  input logic [NUM_CLANES-1:0] rd_req_i,
  input logic [NUM_CLANES-1:0][ENT_W-1:0] rd_ent_i,
  input logic [NUM_CLANES-1:0][WADDR_W-1:0] rd_addr_i,
  output logic [NUM_CLANES-1:0] rd_gnt_o,
  output logic [NUM_CLANES-1:0][DW-1:0] rd_data_o,
  output logic [NUM_CLANES-1:0][WCNT_W-1:0] rd_wcnt_o,
  output logic [NUM_CLANES-1:0] rd_wend_err_o,
  output logic [NUM_CLANES-1:0][1:0] rd_wresp_o,
  input logic [NUM_CLANES-1:0] rd_end_i,
  input logic [NUM_CLANES-1:0][ENT_W-1:0] rd_end_ent_i
);
  if (ENT_N < 1 || WORDS < 2 || (WORDS & (WORDS - 1)) != 0) begin : g_bad_params
    $error("amp_seg_pbuf: ENT_N must be at least 1 and WORDS a power of two of at least 2");
  end

  // Entry state
  logic [     ENT_N-1:0]              busy_q;
  logic [     ENT_N-1:0][ LANE_W-1:0] wlane_q;  // writer lane
  logic [     ENT_N-1:0][ LANE_W-1:0] rlane_q;  // reader lane
  logic [     ENT_N-1:0][ WCNT_W-1:0] wcnt_q;  // words written
  logic [     ENT_N-1:0]              wend_q;  // the writer has ended
  logic [     ENT_N-1:0]              werr_q;  // ... on a read error
  logic [     ENT_N-1:0][        1:0] wresp_q;
  logic [     ENT_N-1:0]              rend_q;  // the reader has ended
  // Registered writes
  logic [     ENT_N-1:0]              we_q;
  logic [     ENT_N-1:0][     DW-1:0] wdata_q;
  // Open and allocation
  logic [NUM_CLANES-1:0]              open_sel;
  logic [    LANE_W-1:0]              open_idx;
  logic                               open_any;
  logic [    SLOT_W-1:0]              key_slot;
  logic [ SEG_IDX_W-1:0]              key_seg;
  logic [     ROW_N-1:0]              row_match;
  logic [    LANE_W-1:0]              match_lane;
  logic [     ENT_N-1:0]              ent_free_first;
  logic [     ENT_W-1:0]              free_idx;
  logic                               alloc;
  // Reads
  logic [     ENT_N-1:0]              ent_rd;
  logic [     ENT_N-1:0][WADDR_W-1:0] ent_raddr;
  logic [     ENT_N-1:0][     DW-1:0] ent_rdata;
  logic [NUM_CLANES-1:0][  ENT_W-1:0] rsel_q;  // entry of the lane's last read

  // -------------------------------------------------------------------------------------------
  // Open: the lowest-indexed requesting lane; its key against every open reader row
  // -------------------------------------------------------------------------------------------
  assign open_sel = open_req_i & (~open_req_i + 1'b1);
  assign open_any = (open_req_i != '0);

  always_comb begin
    open_idx = '0;
    for (int l = NUM_CLANES - 1; l >= 0; l--) begin
      if (open_req_i[l]) begin
        open_idx = LANE_W'(l);
      end
    end
  end

  assign key_slot = open_slot_i[open_idx];
  assign key_seg  = open_seg_i[open_idx];

  always_comb begin
    match_lane = '0;
    for (int unsigned l = 0; l < NUM_CLANES; l++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        row_match[2*l+c] = row_open_i[l][c] && row_slot_i[l][c] == key_slot &&
            row_seg_i[l][c] == key_seg;
        if (row_match[2*l+c]) begin
          match_lane = LANE_W'(l);
        end
      end
    end
  end

  assign ent_free_first = ~busy_q & (busy_q + 1'b1);

  always_comb begin
    free_idx = '0;
    for (int e = ENT_N - 1; e >= 0; e--) begin
      if (!busy_q[e]) begin
        free_idx = ENT_W'(e);
      end
    end
  end

  assign alloc      = open_any & (row_match != '0) & (~busy_q != '0);
  assign open_ack_o = open_sel;
  assign open_hit_o = alloc;
  assign row_ent_o  = free_idx;

  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_row
    assign row_fwd_o[l] = alloc ? row_match[2*l+:2] : 2'b00;
  end

  // -------------------------------------------------------------------------------------------
  // Entries
  // -------------------------------------------------------------------------------------------
  for (genvar e = 0; e < ENT_N; e++) begin : g_ent
    logic here;
    logic wend_evt;
    logic rend_evt;

    assign here = alloc & ent_free_first[e];
    assign wend_evt = busy_q[e] & ~wend_q[e] & wr_end_i[wlane_q[e]];
    always_comb begin
      rend_evt = 1'b0;
      for (int unsigned l = 0; l < NUM_CLANES; l++) begin
        if (rd_end_i[l] && rd_end_ent_i[l] == ENT_W'(e) && rlane_q[e] == LANE_W'(l)) begin
          rend_evt = busy_q[e];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        busy_q[e] <= 1'b0;
        we_q[e]   <= 1'b0;
        wend_q[e] <= 1'b0;
        rend_q[e] <= 1'b0;
        werr_q[e] <= 1'b0;
        wcnt_q[e] <= '0;
      end else if (here) begin
        busy_q[e] <= 1'b1;
        we_q[e]   <= 1'b0;
        wend_q[e] <= 1'b0;
        rend_q[e] <= 1'b0;
        werr_q[e] <= 1'b0;
        wcnt_q[e] <= '0;
      end else begin
        // The write of a beat taken in this cycle lands in the next one.
        we_q[e] <= busy_q[e] & ~wend_q[e] & wr_valid_i[wlane_q[e]];
        if (we_q[e]) begin
          wcnt_q[e] <= wcnt_q[e] + 1'b1;
        end
        if (wend_evt) begin
          wend_q[e] <= 1'b1;
          werr_q[e] <= wr_end_err_i[wlane_q[e]];
        end
        if (rend_evt) begin
          rend_q[e] <= 1'b1;
        end
        if (busy_q[e] && wend_q[e] && rend_q[e] && !we_q[e]) begin
          busy_q[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (here) begin
        wlane_q[e] <= open_idx;
        rlane_q[e] <= match_lane;
      end
      if (wend_evt) begin
        wresp_q[e] <= wr_end_resp_i[wlane_q[e]];
      end
      if (busy_q[e] && !wend_q[e] && wr_valid_i[wlane_q[e]]) begin
        wdata_q[e] <= wr_data_i[wlane_q[e]];
      end
    end

    // The reader's word read, when no write takes the port in this cycle.
    assign ent_rd[e] = busy_q[e] & rd_req_i[rlane_q[e]] & (rd_ent_i[rlane_q[e]] == ENT_W'(e)) &
        ~we_q[e];
    assign ent_raddr[e] = rd_addr_i[rlane_q[e]];

    amp_ram_1p #(
      .DEPTH(WORDS),
      .WIDTH(DW)
    ) u_ram (
      .clk_i     (clk_i),
      .req_i     (we_q[e] | ent_rd[e]),
      .we_i      (we_q[e]),
      .addr_i    (we_q[e] ? WADDR_W'(wcnt_q[e]) : ent_raddr[e]),
      .wdata_i   (wdata_q[e]),
      .rdata_o   (ent_rdata[e]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end

  // -------------------------------------------------------------------------------------------
  // Reader side per lane: grant, data of the last read, the entry's write state
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_CLANES; l++) begin : g_rd
    logic [ENT_W-1:0] ent;

    assign ent = rd_ent_i[l];
    assign rd_gnt_o[l] = rd_req_i[l] & busy_q[ent] & (rlane_q[ent] == LANE_W'(l)) & ~we_q[ent];
    assign rd_data_o[l] = ent_rdata[rsel_q[l]];
    assign rd_wcnt_o[l] = wcnt_q[ent];
    // A writer's error counts only once no write of it is in flight.
    assign rd_wend_err_o[l] = wend_q[ent] & werr_q[ent] & ~we_q[ent];
    assign rd_wresp_o[l] = wresp_q[ent];

    always_ff @(posedge clk_i) begin
      if (rd_gnt_o[l]) begin
        rsel_q[l] <= ent;
      end
    end
  end
endmodule : amp_seg_pbuf
