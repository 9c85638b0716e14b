// amp_wdma_ids: AXI write ID allocation and B response path of the write DMA.
// IDs 0 .. OUTSTANDING-1 are handed out first in order from a counter, then from a free-list
// FIFO in the order their B responses returned, so every outstanding write has a distinct ID.
// alloc_i takes alloc_id_o in the cycle of the grant (only while free_cnt_o is non-zero) and
// records the burst's port and stream slot in the ID table. B responses are always accepted
// (m_axi_bready high out of reset): stage 1 registers the response; stage 2 reads the ID table,
// returns the ID to the free list and registers the done event (port, slot, response), which is
// presented on done_* the cycle after. free_cnt_o counts the IDs available to the arbiter.
module amp_wdma_ids
  import amp_pkg::*;
#(
  parameter  int unsigned OUTSTANDING = 32,
  parameter  int unsigned PORT_W      = 3,
  parameter  int unsigned SLOT_W      = 2,
  localparam int unsigned FCNT_W      = $clog2(OUTSTANDING + 1),
  localparam int unsigned IDX_W       = (OUTSTANDING > 1) ? $clog2(OUTSTANDING) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // Allocation (grant)
  output logic [  FCNT_W-1:0] free_cnt_o,
  output logic [AXI_ID_W-1:0] alloc_id_o,
  input  logic                alloc_i,
  input  logic [  PORT_W-1:0] alloc_port_i,
  input  logic [  SLOT_W-1:0] alloc_slot_i,
  // AXI4 B channel
  input  logic [AXI_ID_W-1:0] m_axi_bid,
  input  logic [         1:0] m_axi_bresp,
  input  logic                m_axi_bvalid,
  output logic                m_axi_bready,
  // Done event to the stream slots
  output logic                done_valid_o,
  output logic [  PORT_W-1:0] done_port_o,
  output logic [  SLOT_W-1:0] done_slot_o,
  output logic [         1:0] done_resp_o
);
  initial begin
    if (OUTSTANDING < 1 || OUTSTANDING > (1 << AXI_ID_W)) begin
      $error("amp_wdma_ids: OUTSTANDING must be 1 .. 2**AXI_ID_W");
    end
  end

  logic [     FCNT_W-1:0]             free_cnt_q;
  logic [     FCNT_W-1:0]             fresh_q;  // IDs fresh_q .. OUTSTANDING-1 were never used
  logic                               fresh_left;
  logic                               fl_valid;
  logic [   AXI_ID_W-1:0]             fl_id;
  logic                               fl_pop;
  logic                               fl_push_ready;
  logic [     FCNT_W-1:0]             fl_level;
  logic [OUTSTANDING-1:0][PORT_W-1:0] tbl_port_q;
  logic [OUTSTANDING-1:0][SLOT_W-1:0] tbl_slot_q;
  logic                               bready_q;
  logic                               b1_valid_q;
  logic [   AXI_ID_W-1:0]             b1_id_q;
  logic [            1:0]             b1_resp_q;
  logic                               done_valid_q;
  logic [     PORT_W-1:0]             done_port_q;
  logic [     SLOT_W-1:0]             done_slot_q;
  logic [            1:0]             done_resp_q;

  // Allocation: fresh IDs first, then returned ones.
  assign fresh_left = (fresh_q != FCNT_W'(OUTSTANDING));
  assign alloc_id_o = fresh_left ? AXI_ID_W'(fresh_q) : fl_id;
  assign fl_pop = alloc_i & ~fresh_left;
  assign free_cnt_o = free_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      free_cnt_q <= FCNT_W'(OUTSTANDING);
    end else begin
      if (alloc_i && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (alloc_i && !b1_valid_q) begin
        free_cnt_q <= free_cnt_q - 1'b1;
      end else if (b1_valid_q && !alloc_i) begin
        free_cnt_q <= free_cnt_q + 1'b1;
      end
    end
  end

  // The ID table entry of an ID is written at its allocation and read in B stage 2. The ID is
  // pushed to the free list in that same cycle and can be allocated again one cycle later at
  // the earliest, after the read.
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      tbl_port_q[IDX_W'(alloc_id_o)] <= alloc_port_i;
      tbl_slot_q[IDX_W'(alloc_id_o)] <= alloc_slot_i;
    end
  end

  amp_fifo_sync #(
    .WIDTH(AXI_ID_W),
    .DEPTH(OUTSTANDING)
  ) u_free_list (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(b1_valid_q),
    .push_ready_o(fl_push_ready),
    .push_data_i (b1_id_q),
    .pop_valid_o (fl_valid),
    .pop_ready_i (fl_pop),
    .pop_data_o  (fl_id),
    .level_o     (fl_level)
  );

  // B stage 1: register the response.
  assign m_axi_bready = bready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bready_q   <= 1'b0;
      b1_valid_q <= 1'b0;
    end else begin
      bready_q   <= 1'b1;
      b1_valid_q <= m_axi_bvalid & bready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid && bready_q) begin
      b1_id_q   <= m_axi_bid;
      b1_resp_q <= m_axi_bresp;
    end
  end

  // B stage 2: look up the port and slot of the ID.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= b1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      done_port_q <= tbl_port_q[IDX_W'(b1_id_q)];
      done_slot_q <= tbl_slot_q[IDX_W'(b1_id_q)];
      done_resp_q <= b1_resp_q;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_port_o  = done_port_q;
  assign done_slot_o  = done_slot_q;
  assign done_resp_o  = done_resp_q;
endmodule : amp_wdma_ids
