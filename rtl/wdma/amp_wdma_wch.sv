// amp_wdma_wch: W channel engine of the write DMA.
// Granted bursts enter the W queue (WQ_DEPTH entries: port and AWLEN) in AW order. The engine
// takes one burst at a time and reads its beats, one per cycle, from the burst buffer of its
// port; read data returns one cycle later and enters a three-entry W output queue that drives
// m_axi_w*. A read is issued only when the output queue has room for it counting the read in
// flight, so returning data is never lost and m_axi_wready stalls only stop the reads. The next
// burst's first beat is read straight from the W queue head, so bursts follow without a gap.
// AXI4 write data is not interleaved: W beats follow AW order.
// Latency: W queue push to first m_axi_wvalid 3 cycles (push at 0, read at 1, valid at 3).
module amp_wdma_wch
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_PORTS  = 8,
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned WQ_DEPTH   = 4,
  localparam int unsigned PORT_W     = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned BEAT_W     = $clog2(AXI_MAX_BEATS),
  localparam int unsigned WORD_W     = DATA_BYTES * 9
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // W queue push (grant)
  input  logic                                wq_push_i,
  output logic                                wq_ready_o,
  input  logic [      PORT_W-1:0]             wq_port_i,
  input  logic [      BEAT_W-1:0]             wq_len_i,
  // Burst buffer reads
  output logic [   NUM_PORTS-1:0]             rd_en_o,
  input  logic [   NUM_PORTS-1:0][WORD_W-1:0] rd_word_i,
  // AXI4 W channel
  output logic [DATA_BYTES*8-1:0]             m_axi_wdata,
  output logic [  DATA_BYTES-1:0]             m_axi_wstrb,
  output logic                                m_axi_wlast,
  output logic                                m_axi_wvalid,
  input  logic                                m_axi_wready
);
  localparam int unsigned WF_DEPTH = 3;  // read latency 1 + full rate
  localparam int unsigned WF_LVL_W = $clog2(WF_DEPTH + 1);
  localparam int unsigned WF_W = 1 + WORD_W;  // {wlast, strobes, data}
  localparam int unsigned WQL_W = $clog2(WQ_DEPTH + 1);

  initial begin
    if (WQ_DEPTH < 1) $error("amp_wdma_wch: WQ_DEPTH must be at least 1");
  end

  logic                wq_push_ready;
  logic                wq_valid;
  logic [  PORT_W-1:0] wq_port;
  logic [  BEAT_W-1:0] wq_len;
  logic                wq_pop;
  logic [   WQL_W-1:0] wq_level;
  logic                cur_valid_q;  // a burst is being read
  logic [  PORT_W-1:0] cur_port_q;
  logic [  BEAT_W-1:0] cur_left_q;  // beats left after the next read
  logic                eff_valid;  // a burst is being read or waits at the W queue head
  logic [  PORT_W-1:0] eff_port;
  logic [  BEAT_W-1:0] eff_left;
  logic                rd_issue;
  logic                rd_last;
  logic                rd_pend_q;  // a read returns this cycle
  logic [  PORT_W-1:0] rd_port_q;
  logic                rd_last_q;
  logic                wf_push_ready;
  logic                wf_valid;
  logic [    WF_W-1:0] wf_data;
  logic [WF_LVL_W-1:0] wf_level;
  logic                wf_room;

  amp_fifo_sync #(
    .WIDTH(PORT_W + BEAT_W),
    .DEPTH(WQ_DEPTH)
  ) u_wq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(wq_push_i),
    .push_ready_o(wq_push_ready),
    .push_data_i ({wq_port_i, wq_len_i}),
    .pop_valid_o (wq_valid),
    .pop_ready_i (wq_pop),
    .pop_data_o  ({wq_port, wq_len}),
    .level_o     (wq_level)
  );

  // Push ready from the registered level only, so the grant does not wait on this cycle's pop.
  assign wq_ready_o = (32'(wq_level) < WQ_DEPTH);

  // Read issue: room in the output queue for this read and the one in flight. The first beat of
  // a burst is read straight from the head of the W queue, so bursts follow without a gap.
  assign eff_valid = cur_valid_q | wq_valid;
  assign eff_port = cur_valid_q ? cur_port_q : wq_port;
  assign eff_left = cur_valid_q ? cur_left_q : wq_len;
  assign wf_room = (WF_LVL_W'(wf_level) + WF_LVL_W'(rd_pend_q)) < WF_LVL_W'(WF_DEPTH);
  assign rd_issue = eff_valid & wf_room;
  assign rd_last = (eff_left == '0);
  assign wq_pop = rd_issue & ~cur_valid_q;

  always_comb begin
    rd_en_o = '0;
    rd_en_o[eff_port] = rd_issue;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      rd_pend_q   <= 1'b0;
    end else begin
      if (rd_issue) begin
        cur_valid_q <= ~rd_last;
      end
      rd_pend_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      cur_port_q <= eff_port;
      cur_left_q <= eff_left - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_port_q <= eff_port;
      rd_last_q <= rd_last;
    end
  end

  // Output queue: the read data of the port read last cycle.
  amp_fifo_sync #(
    .WIDTH(WF_W),
    .DEPTH(WF_DEPTH)
  ) u_wf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rd_pend_q),
    .push_ready_o(wf_push_ready),
    .push_data_i ({rd_last_q, rd_word_i[rd_port_q]}),
    .pop_valid_o (wf_valid),
    .pop_ready_i (m_axi_wready),
    .pop_data_o  (wf_data),
    .level_o     (wf_level)
  );

  assign m_axi_wvalid = wf_valid;
  assign m_axi_wlast  = wf_data[WF_W-1];
  assign m_axi_wstrb  = wf_data[DATA_BYTES*8+:DATA_BYTES];
  assign m_axi_wdata  = wf_data[DATA_BYTES*8-1:0];
endmodule : amp_wdma_wch
