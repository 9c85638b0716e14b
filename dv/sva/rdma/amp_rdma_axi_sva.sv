// amp_rdma_axi_sva: checker of the read DMA's AXI4 AR and R channels (bound to amp_rdma).
// Tracks the IDs of outstanding bursts (AR handshake to the rlast handshake) itself, from the
// bus alone, and checks: AR payload stable while ARVALID waits; ARLEN at most 7; full-width
// INCR bursts, beat-aligned, never across 4 KiB; IDs unique among outstanding bursts and below
// OUTSTANDING; R beats only for outstanding IDs and never more than ARLEN + 1 of them; RREADY
// high after reset. Covers the outstanding limit.
module amp_rdma_axi_sva #(
  parameter int unsigned DATA_BYTES  = 32,
  parameter int unsigned OUTSTANDING = 64
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic [ 5:0] m_axi_arid,
  input logic [47:0] m_axi_araddr,
  input logic [ 7:0] m_axi_arlen,
  input logic [ 2:0] m_axi_arsize,
  input logic [ 1:0] m_axi_arburst,
  input logic        m_axi_arvalid,
  input logic        m_axi_arready,
  input logic [ 5:0] m_axi_rid,
  input logic [ 1:0] m_axi_rresp,
  input logic        m_axi_rlast,
  input logic        m_axi_rvalid,
  input logic        m_axi_rready
);
  localparam int unsigned OFF_W = $clog2(DATA_BYTES);

  logic        [63:0] busy_q;
  logic        [ 8:0] beats_left_q                                            [64];
  logic               ar_fire;
  logic               r_fire;
  logic        [12:0] ar_end;  // offset in the 4 KiB page just past the burst
  int unsigned        busy_count;

  assign ar_fire = m_axi_arvalid & m_axi_arready;
  assign r_fire  = m_axi_rvalid & m_axi_rready;
  assign ar_end  = 13'(m_axi_araddr[11:0]) + 13'((32'(m_axi_arlen) + 32'd1) * DATA_BYTES);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (ar_fire) begin
        busy_q[m_axi_arid] <= 1'b1;
        beats_left_q[m_axi_arid] <= 9'(m_axi_arlen) + 9'd1;
      end
      if (r_fire) begin
        beats_left_q[m_axi_rid] <= beats_left_q[m_axi_rid] - 9'd1;
        if (m_axi_rlast) begin
          busy_q[m_axi_rid] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    busy_count = 0;
    for (int i = 0; i < 64; i++) begin
      busy_count += int'(busy_q[i]);
    end
  end

  // AR channel
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_arlen_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid |-> m_axi_arlen <= 8'd7);
  a_ar_full_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> m_axi_arsize == 3'(OFF_W) && m_axi_arburst == 2'b01);
  a_ar_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> m_axi_araddr[OFF_W-1:0] == '0);
  a_ar_no_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid |-> ar_end <= 13'd4096);
  a_ar_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid |-> 32'(m_axi_arid) < OUTSTANDING);
  a_ar_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !busy_q[m_axi_arid]);

  // R channel
  a_r_id_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> busy_q[m_axi_rid]);
  a_r_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> beats_left_q[m_axi_rid] != 9'd0 &&
      (m_axi_rlast == (beats_left_q[m_axi_rid] == 9'd1)));
  a_rready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni [* 2] |-> m_axi_rready);

  // Outstanding limit
  c_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_count == OUTSTANDING);
  c_r_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && m_axi_rresp == 2'b10);
  c_r_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && m_axi_rresp == 2'b11);
endmodule : amp_rdma_axi_sva
