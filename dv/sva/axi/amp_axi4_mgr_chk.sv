// amp_axi4_mgr_chk: protocol checker for the AXI4 manager port of amp_top (bound, passive).
// Checks, with the manager's reset disabling them: every VALID stays high with a stable payload
// until its READY (all five channels, so the host memory model is checked as well); AW and AR
// are INCR bursts of at most 8 full-width beats that never cross a 4 KiB boundary, AxLOCK 0,
// with the attributes of the integration guide (ARCACHE 0011, ARPROT 000, ARQOS 0; AWCACHE 0010,
// AWPROT 010, AWQOS F or 0);
// W bursts end with WLAST on exactly the beat the AW length gives (W may lead its AW); at most
// RD_OUTSTANDING read and WR_OUTSTANDING write bursts in flight; no AWVALID, WVALID or ARVALID
// in the cycle after a sampled reset.
// Tracking: a FIFO of AW lengths and a FIFO of completed W burst lengths are compared at their
// heads, so W bursts may run ahead of their AW by up to W_AHEAD bursts (checker capacity,
// itself asserted). No outputs; no latency.
module amp_axi4_mgr_chk #(
  parameter int unsigned DATA_W         = 256,
  parameter int unsigned ID_W           = 6,
  parameter int unsigned ADDR_W         = 48,
  parameter int unsigned RD_OUTSTANDING = 64,
  parameter int unsigned WR_OUTSTANDING = 32,
  parameter int unsigned W_AHEAD        = 8
) (
  // Clock and the manager's reset (active low)
  input logic                clk_i,
  input logic                rst_ni,
  // Write address
  input logic [    ID_W-1:0] awid,
  input logic [  ADDR_W-1:0] awaddr,
  input logic [         7:0] awlen,
  input logic [         2:0] awsize,
  input logic [         1:0] awburst,
  input logic                awlock,
  input logic [         3:0] awcache,
  input logic [         2:0] awprot,
  input logic [         3:0] awqos,
  input logic                awvalid,
  input logic                awready,
  // Write data
  input logic [  DATA_W-1:0] wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wlast,
  input logic                wvalid,
  input logic                wready,
  // Write response
  input logic [    ID_W-1:0] bid,
  input logic [         1:0] bresp,
  input logic                bvalid,
  input logic                bready,
  // Read address
  input logic [    ID_W-1:0] arid,
  input logic [  ADDR_W-1:0] araddr,
  input logic [         7:0] arlen,
  input logic [         2:0] arsize,
  input logic [         1:0] arburst,
  input logic                arlock,
  input logic [         3:0] arcache,
  input logic [         2:0] arprot,
  input logic [         3:0] arqos,
  input logic                arvalid,
  input logic                arready,
  // Read data
  input logic [    ID_W-1:0] rid,
  input logic [  DATA_W-1:0] rdata,
  input logic [         1:0] rresp,
  input logic                rlast,
  input logic                rvalid,
  input logic                rready
);
  localparam int unsigned DATA_BYTES = DATA_W / 8;
  localparam logic [2:0] FULL_SIZE = 3'($clog2(DATA_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned MAX_BEATS = 8;
  localparam logic [3:0] AR_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AR_PROT = 3'b000;
  localparam logic [3:0] AR_QOS = 4'h0;
  localparam logic [3:0] AW_CACHE = 4'b0010;  // normal, non-cacheable, non-bufferable
  localparam logic [2:0] AW_PROT = 3'b010;
  localparam logic [3:0] AW_QOS_PRIORITY = 4'hF;  // completion records and MSI writes
  localparam logic [3:0] AW_QOS_DATA = 4'h0;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned AWQ_DEPTH = 64;
  localparam int unsigned AWQ_PTR_W = $clog2(AWQ_DEPTH);
  localparam int unsigned WQ_PTR_W = $clog2(W_AHEAD);
  localparam int unsigned CNT_W = 8;
  localparam int unsigned BEAT_W = 4;

  initial begin
    if (DATA_W != 128 && DATA_W != 256) $error("amp_axi4_mgr_chk: DATA_W must be 128 or 256");
    if (RD_OUTSTANDING < 1 || RD_OUTSTANDING > 64) $error("amp_axi4_mgr_chk: RD_OUTSTANDING");
    if (WR_OUTSTANDING < 1 || WR_OUTSTANDING > 64) $error("amp_axi4_mgr_chk: WR_OUTSTANDING");
    if (W_AHEAD < 2 || (W_AHEAD & (W_AHEAD - 1)) != 0) $error("amp_axi4_mgr_chk: W_AHEAD");
  end

  // Handshakes
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  // Last byte address of a burst, from its (size-aligned) start address.
  logic [ADDR_W-1:0] aw_first;
  logic [ADDR_W-1:0] aw_last;
  logic [ADDR_W-1:0] ar_first;
  logic [ADDR_W-1:0] ar_last;
  assign aw_first = (awaddr >> awsize) << awsize;
  assign aw_last  = aw_first + ((ADDR_W'(awlen) + 1) << awsize) - 1;
  assign ar_first = (araddr >> arsize) << arsize;
  assign ar_last  = ar_first + ((ADDR_W'(arlen) + 1) << arsize) - 1;

  // Bursts in flight
  logic [CNT_W-1:0] rd_out_q;
  logic [CNT_W-1:0] wr_out_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + CNT_W'(ar_hs) - CNT_W'(r_hs && rlast);
      wr_out_q <= wr_out_q + CNT_W'(aw_hs) - CNT_W'(b_hs);
    end
  end

  // AW lengths waiting for their W burst, and W burst lengths waiting for their AW.
  logic [          7:0] awq_mem_q [AWQ_DEPTH];
  logic [AWQ_PTR_W-1:0] awq_wr_q;
  logic [AWQ_PTR_W-1:0] awq_rd_q;
  logic [  AWQ_PTR_W:0] awq_cnt_q;
  logic [   BEAT_W-1:0] wq_mem_q  [  W_AHEAD];
  logic [ WQ_PTR_W-1:0] wq_wr_q;
  logic [ WQ_PTR_W-1:0] wq_rd_q;
  logic [   WQ_PTR_W:0] wq_cnt_q;
  logic [   BEAT_W-1:0] w_beat_q;
  logic                 pair_pop;
  logic                 awq_push;
  logic                 wq_push;
  assign awq_push = aw_hs;
  assign wq_push  = w_hs && wlast;
  assign pair_pop = (awq_cnt_q != 0) && (wq_cnt_q != 0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awq_wr_q  <= '0;
      awq_rd_q  <= '0;
      awq_cnt_q <= '0;
      wq_wr_q   <= '0;
      wq_rd_q   <= '0;
      wq_cnt_q  <= '0;
      w_beat_q  <= '0;
    end else begin
      if (awq_push) awq_wr_q <= awq_wr_q + 1'b1;
      if (pair_pop) awq_rd_q <= awq_rd_q + 1'b1;
      awq_cnt_q <= awq_cnt_q + (AWQ_PTR_W + 1)'(awq_push) - (AWQ_PTR_W + 1)'(pair_pop);
      if (wq_push) wq_wr_q <= wq_wr_q + 1'b1;
      if (pair_pop) wq_rd_q <= wq_rd_q + 1'b1;
      wq_cnt_q <= wq_cnt_q + (WQ_PTR_W + 1)'(wq_push) - (WQ_PTR_W + 1)'(pair_pop);
      if (w_hs) w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (awq_push) awq_mem_q[awq_wr_q] <= awlen;
    if (wq_push) wq_mem_q[wq_wr_q] <= w_beat_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Handshake rules: VALID held until READY, payload stable meanwhile
  // ---------------------------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  // ---------------------------------------------------------------------------------------------
  // Burst shape
  // ---------------------------------------------------------------------------------------------
  a_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> awlen < 8'(MAX_BEATS));
  a_ar_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> arlen < 8'(MAX_BEATS));
  a_aw_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> awburst == BURST_INCR);
  a_ar_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> arburst == BURST_INCR);
  a_aw_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> awsize == FULL_SIZE);
  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> arsize == FULL_SIZE);
  a_aw_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> !awlock);
  a_ar_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> !arlock);
  a_ar_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> arcache == AR_CACHE && arprot == AR_PROT && arqos == AR_QOS);
  a_aw_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> awcache == AW_CACHE && awprot == AW_PROT
            && (awqos == AW_QOS_PRIORITY || awqos == AW_QOS_DATA));
  a_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> aw_last[ADDR_W-1:PAGE_W] == awaddr[ADDR_W-1:PAGE_W]);
  a_ar_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> ar_last[ADDR_W-1:PAGE_W] == araddr[ADDR_W-1:PAGE_W]);

  // ---------------------------------------------------------------------------------------------
  // WLAST: no W burst longer than 8 beats; each W burst has the length of its AW
  // ---------------------------------------------------------------------------------------------
  a_w_max_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_hs && (w_beat_q == BEAT_W'(MAX_BEATS - 1)) |-> wlast);
  a_wlast_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_pop |-> awq_mem_q[awq_rd_q] == 8'(wq_mem_q[wq_rd_q]));
  a_awq_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awq_push |-> awq_cnt_q < (AWQ_PTR_W + 1)'(AWQ_DEPTH));
  a_w_ahead_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push |-> wq_cnt_q < (WQ_PTR_W + 1)'(W_AHEAD));

  // ---------------------------------------------------------------------------------------------
  // Bursts in flight
  // ---------------------------------------------------------------------------------------------
  a_rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out_q <= CNT_W'(RD_OUTSTANDING));
  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out_q <= CNT_W'(WR_OUTSTANDING));
  a_r_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> rd_out_q != 0);
  a_b_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid |-> wr_out_q != 0);

  // ---------------------------------------------------------------------------------------------
  // Reset values: the manager's VALID outputs are low in the cycle after a sampled reset
  // ---------------------------------------------------------------------------------------------
  a_reset_valid :
  assert property (@(posedge clk_i) !rst_ni |=> !awvalid && !wvalid && !arvalid);

  // Cover points
  c_aw_full_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_hs && awlen == 8'(MAX_BEATS - 1));
  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wq_push && awq_cnt_q == 0);
  c_r_multi_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_hs && rd_out_q > 1);
  c_aw_page_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_hs && aw_last[PAGE_W-1:0] == PAGE_W'(PAGE_BYTES - 1));
  c_ar_page_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ar_hs && ar_last[PAGE_W-1:0] == PAGE_W'(PAGE_BYTES - 1));
  // Pauses on all five channels: READY low on AW, W and AR; VALID gaps on R and B while
  // transactions are outstanding; both error responses on B
  c_aw_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) awvalid && !awready);
  c_w_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready);
  c_ar_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arvalid && !arready);
  c_r_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_out_q != 0 && !rvalid);
  c_b_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_out_q != 0 && !bvalid);
  c_r_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready);
  c_b_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid && bready && bresp == 2'b10);
  c_b_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid && bready && bresp == 2'b11);
endmodule : amp_axi4_mgr_chk
