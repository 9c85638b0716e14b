// amp_wdma_sva: AXI4 write-channel and arbitration checker of amp_wdma, bound into every
// instance (amp_wdma_bind). Checks AW and W payload stability, AWLEN at most 7, aligned full-width
// INCR bursts that never cross 4 KiB, WLAST on the last beat and beats per burst = AWLEN + 1
// (W may lead AW, so W burst lengths and AW lengths are matched in order), unique outstanding
// IDs and B only for an outstanding ID, the outstanding count, one-hot grants, priority ports
// winning the slot, the reserved ID. Cover points: outstanding limit reached, a priority grant
// while a data port requests, the AW register stalled.
module amp_wdma_sva
  import amp_pkg::*;
#(
  parameter int unsigned                 NUM_PORTS      = 8,
  parameter int unsigned                 DATA_BYTES     = 32,
  parameter int unsigned                 OUTSTANDING    = 32,
  parameter logic        [NUM_PORTS-1:0] PRIORITY_PORTS = '0,
  parameter int unsigned                 RESERVED_IDS   = 0,
  parameter int unsigned                 FCNT_W         = 6
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic [    AXI_ID_W-1:0] m_axi_awid,
  input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
  input logic [   AXI_LEN_W-1:0] m_axi_awlen,
  input logic [             2:0] m_axi_awsize,
  input logic [             1:0] m_axi_awburst,
  input logic                    m_axi_awvalid,
  input logic                    m_axi_awready,
  input logic [DATA_BYTES*8-1:0] m_axi_wdata,
  input logic [  DATA_BYTES-1:0] m_axi_wstrb,
  input logic                    m_axi_wlast,
  input logic                    m_axi_wvalid,
  input logic                    m_axi_wready,
  input logic [    AXI_ID_W-1:0] m_axi_bid,
  input logic                    m_axi_bvalid,
  input logic                    m_axi_bready,
  input logic [   NUM_PORTS-1:0] desc_valid,
  input logic [   NUM_PORTS-1:0] gnt,
  input logic                    fire,
  input logic                    issue_ok,
  input logic [      FCNT_W-1:0] free_cnt,
  input logic [   NUM_PORTS-1:0] evt_burst_o
);
  localparam int unsigned QD = 64;  // matcher queue depth, above any burst count in flight
  localparam int unsigned OCNT_W = $clog2(OUTSTANDING + 1) + 1;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  assign aw_fire = m_axi_awvalid & m_axi_awready;
  assign w_fire  = m_axi_wvalid & m_axi_wready;
  assign b_fire  = m_axi_bvalid & m_axi_bready;

  // Handshake stability.
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Burst shape.
  a_awlen_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS));
  a_aw_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> (m_axi_awaddr % AXI_ADDR_W'(DATA_BYTES)) == '0);
  a_aw_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> m_axi_awsize == 3'($clog2(
      DATA_BYTES
  )) && m_axi_awburst == 2'b01);
  a_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> (32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * DATA_BYTES) <= 4096);

  // W burst lengths against AW lengths, in order.
  logic [AXI_LEN_W-1:0] awq_len_q[QD];
  logic [AXI_LEN_W-1:0] wq_len_q [QD];
  logic [5:0] awq_wr_q, awq_rd_q, wq_wr_q, wq_rd_q;
  logic [6:0] awq_cnt_q, wq_cnt_q;
  logic [AXI_LEN_W-1:0] wbeat_q;
  logic match;
  assign match = (awq_cnt_q != '0) && (wq_cnt_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awq_wr_q  <= '0;
      awq_rd_q  <= '0;
      wq_wr_q   <= '0;
      wq_rd_q   <= '0;
      awq_cnt_q <= '0;
      wq_cnt_q  <= '0;
      wbeat_q   <= '0;
    end else begin
      if (aw_fire) begin
        awq_len_q[awq_wr_q] <= m_axi_awlen;
        awq_wr_q <= awq_wr_q + 1'b1;
      end
      if (w_fire) begin
        wbeat_q <= m_axi_wlast ? '0 : wbeat_q + 1'b1;
        if (m_axi_wlast) begin
          wq_len_q[wq_wr_q] <= wbeat_q;
          wq_wr_q <= wq_wr_q + 1'b1;
        end
      end
      if (match) begin
        awq_rd_q <= awq_rd_q + 1'b1;
        wq_rd_q  <= wq_rd_q + 1'b1;
      end
      awq_cnt_q <= awq_cnt_q + 7'(aw_fire) - 7'(match);
      wq_cnt_q  <= wq_cnt_q + 7'(w_fire && m_axi_wlast) - 7'(match);
    end
  end

  a_beats_eq_awlen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    match |-> wq_len_q[wq_rd_q] == awq_len_q[awq_rd_q]);
  // When the AW of the W burst in progress is known, WLAST falls exactly on its last beat.
  a_wlast_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && (awq_cnt_q > wq_cnt_q) |->
      m_axi_wlast == (wbeat_q == awq_len_q[awq_rd_q + 6'(wq_cnt_q)]));
  a_w_beats_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> wbeat_q < AXI_LEN_W'(AXI_MAX_BEATS));
  a_matcher_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awq_cnt_q < 7'(QD) && wq_cnt_q < 7'(QD));

  // Outstanding IDs.
  logic [63:0] inuse_q;
  logic [OCNT_W-1:0] out_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inuse_q   <= '0;
      out_cnt_q <= '0;
    end else begin
      if (aw_fire) begin
        inuse_q[m_axi_awid] <= 1'b1;
      end
      if (b_fire) begin
        inuse_q[m_axi_bid] <= 1'b0;
      end
      out_cnt_q <= out_cnt_q + OCNT_W'(aw_fire) - OCNT_W'(b_fire);
    end
  end

  a_awid_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> 32'(m_axi_awid) < OUTSTANDING);
  a_awid_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> !inuse_q[m_axi_awid] || (b_fire && m_axi_bid == m_axi_awid));
  a_bid_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> inuse_q[m_axi_bid]);
  a_out_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_cnt_q <= OCNT_W'(OUTSTANDING));
  a_free_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_cnt) <= OUTSTANDING);
  a_bready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> m_axi_bready);

  // Arbitration.
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> $onehot(
      gnt
  ) && (gnt & desc_valid) == gnt);
  a_fire_needs_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> free_cnt != '0 && issue_ok);
  a_prio_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_ok && free_cnt != '0 && (desc_valid & PRIORITY_PORTS) != '0 |->
      fire && (gnt & PRIORITY_PORTS) != '0);
  a_reserved_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && (gnt & ~PRIORITY_PORTS) != '0 |-> 32'(free_cnt) > RESERVED_IDS);
  a_evt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(evt_burst_o));

  // Cover points.
  c_outstanding_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_cnt_q == OCNT_W'(OUTSTANDING));
  c_no_free_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_cnt == '0 && desc_valid != '0);
  c_prio_over_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fire && (gnt & PRIORITY_PORTS) != '0 && (desc_valid & ~PRIORITY_PORTS) != '0);
  c_aw_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid && !m_axi_awready);
  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_fire && awq_cnt_q <= wq_cnt_q);
endmodule : amp_wdma_sva
