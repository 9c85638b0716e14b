// amp_csr_axil: AXI4-Lite subordinate of the register port (reg_clk), 16-bit byte address,
// 32-bit data. AW, W and AR each have a holding register; AWREADY, WREADY and ARREADY are high
// while it is empty (from flops), so AW and W are accepted in either order. One access at a time
// is issued to the crossing (req_* valid/ready; the response is a one-cycle rsp_valid pulse).
// When a write (address and data held) and a read both wait, they alternate. BRESP, RRESP and
// RDATA come from flops and stay stable until the B or R handshake.
// While xing_up_i is low (the crossing is held in reset) an access is answered SLVERR at once,
// and an access waiting in the crossing when xing_up_i falls is answered SLVERR (RDATA 0).
// Latency: 1 cycle from the holding registers to the request; the response is presented the
// cycle after rsp_valid. AWPROT and ARPROT are not used.
module amp_csr_axil
  import amp_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // AXI4-Lite subordinate: write address
  input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
  input  logic [           2:0] s_axil_awprot,
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  // AXI4-Lite subordinate: write data
  input  logic [CSR_DATA_W-1:0] s_axil_wdata,
  input  logic [CSR_STRB_W-1:0] s_axil_wstrb,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  // AXI4-Lite subordinate: write response
  output logic [           1:0] s_axil_bresp,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  // AXI4-Lite subordinate: read address
  input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
  input  logic [           2:0] s_axil_arprot,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  // AXI4-Lite subordinate: read data
  output logic [CSR_DATA_W-1:0] s_axil_rdata,
  output logic [           1:0] s_axil_rresp,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,
  // Crossing state: high while the reg_clk half of the crossing runs
  input  logic                  xing_up_i,
  // Request to the crossing
  output logic                  req_valid_o,
  input  logic                  req_ready_i,
  output logic                  req_we_o,
  output logic [CSR_ADDR_W-1:0] req_addr_o,
  output logic [CSR_DATA_W-1:0] req_wdata_o,
  output logic [CSR_STRB_W-1:0] req_wstrb_o,
  // Response from the crossing (one-cycle pulse)
  input  logic                  rsp_valid_i,
  input  logic [CSR_DATA_W-1:0] rsp_rdata_i,
  input  logic [           1:0] rsp_resp_i
);
  typedef enum logic [1:0] {
    AXIL_IDLE  = 2'd0,  // choose and issue an access
    AXIL_WAIT  = 2'd1,  // request in the crossing
    AXIL_BRESP = 2'd2,  // BVALID until BREADY
    AXIL_RRESP = 2'd3   // RVALID until RREADY
  } axil_state_e;

  axil_state_e                  state_q;
  axil_state_e                  state_d;
  // Holding registers
  logic                         aw_held_q;
  logic        [CSR_ADDR_W-1:0] aw_addr_q;
  logic                         w_held_q;
  logic        [CSR_DATA_W-1:0] w_data_q;
  logic        [CSR_STRB_W-1:0] w_strb_q;
  logic                         ar_held_q;
  logic        [CSR_ADDR_W-1:0] ar_addr_q;
  // Access selection
  logic                         last_write_q;
  logic                         cur_write_q;
  logic                         write_ready;
  logic                         read_ready;
  logic                         pick_write;
  logic                         pick_read;
  logic                         issue;
  logic                         issue_taken;
  logic                         issue_refused;
  // Response registers
  logic        [           1:0] resp_q;
  logic        [CSR_DATA_W-1:0] rdata_q;
  logic                         rsp_load;
  logic        [           1:0] rsp_resp_d;
  logic        [CSR_DATA_W-1:0] rsp_rdata_d;
  logic                         aw_fire;
  logic                         w_fire;
  logic                         ar_fire;
  logic                         unused_prot;

  assign unused_prot    = ^{s_axil_awprot, s_axil_arprot};

  // Address and data channels: accepted while the holding register is empty and out of reset.
  // rst_ni is the synchronized reset, so READY stays low until the port can answer: a manager
  // may raise VALID at the first edge after its own reset is released.
  assign s_axil_awready = rst_ni & ~aw_held_q;
  assign s_axil_wready  = rst_ni & ~w_held_q;
  assign s_axil_arready = rst_ni & ~ar_held_q;
  assign aw_fire        = s_axil_awvalid & s_axil_awready;
  assign w_fire         = s_axil_wvalid & s_axil_wready;
  assign ar_fire        = s_axil_arvalid & s_axil_arready;

  // Selection: alternate between writes and reads when both wait.
  assign write_ready    = aw_held_q & w_held_q;
  assign read_ready     = ar_held_q;
  assign pick_write     = write_ready & (~read_ready | ~last_write_q);
  assign pick_read      = read_ready & (~write_ready | last_write_q);
  assign issue          = (state_q == AXIL_IDLE) & (pick_write | pick_read);
  // Taken by the crossing, or refused because the crossing is held in reset.
  assign issue_taken    = issue & xing_up_i & req_ready_i;
  assign issue_refused  = issue & ~xing_up_i;

  assign req_valid_o    = issue & xing_up_i;
  assign req_we_o       = pick_write;
  assign req_addr_o     = pick_write ? aw_addr_q : ar_addr_q;
  assign req_wdata_o    = pick_write ? w_data_q : '0;
  assign req_wstrb_o    = pick_write ? w_strb_q : '0;

  // Next state.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AXIL_IDLE: begin
        if (issue_taken) begin
          state_d = AXIL_WAIT;
        end else if (issue_refused) begin
          state_d = pick_write ? AXIL_BRESP : AXIL_RRESP;
        end
      end
      AXIL_WAIT: begin
        if (!xing_up_i || rsp_valid_i) begin
          state_d = cur_write_q ? AXIL_BRESP : AXIL_RRESP;
        end
      end
      AXIL_BRESP: begin
        if (s_axil_bready) begin
          state_d = AXIL_IDLE;
        end
      end
      AXIL_RRESP: begin
        if (s_axil_rready) begin
          state_d = AXIL_IDLE;
        end
      end
      default: begin
        state_d = AXIL_IDLE;
      end
    endcase
  end

  // Response: from the crossing, or SLVERR when the crossing is (or goes) into reset. A response
  // in the cycle the crossing goes into reset is dropped in favour of SLVERR.
  always_comb begin
    rsp_load    = 1'b0;
    rsp_resp_d  = AXI_RESP_SLVERR;
    rsp_rdata_d = '0;
    if (issue_refused) begin
      rsp_load = 1'b1;
    end else if ((state_q == AXIL_WAIT) && !xing_up_i) begin
      rsp_load = 1'b1;
    end else if ((state_q == AXIL_WAIT) && rsp_valid_i) begin
      rsp_load   = 1'b1;
      rsp_resp_d = rsp_resp_i;
      if (!cur_write_q) begin
        rsp_rdata_d = rsp_rdata_i;
      end
    end
  end

  // Control registers.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= AXIL_IDLE;
      aw_held_q    <= 1'b0;
      w_held_q     <= 1'b0;
      ar_held_q    <= 1'b0;
      last_write_q <= 1'b0;
      cur_write_q  <= 1'b0;
      resp_q       <= AXI_RESP_OKAY;
    end else begin
      state_q <= state_d;
      // A holding register empties when its access is issued; it cannot fill in that cycle.
      if (aw_fire) begin
        aw_held_q <= 1'b1;
      end else if ((issue_taken || issue_refused) && pick_write) begin
        aw_held_q <= 1'b0;
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
      end else if ((issue_taken || issue_refused) && pick_write) begin
        w_held_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_held_q <= 1'b1;
      end else if ((issue_taken || issue_refused) && pick_read) begin
        ar_held_q <= 1'b0;
      end
      if (issue_taken || issue_refused) begin
        last_write_q <= pick_write;
        cur_write_q  <= pick_write;
      end
      if (rsp_load) begin
        resp_q <= rsp_resp_d;
      end
    end
  end

  // Datapath registers.
  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
    if (rsp_load) begin
      rdata_q <= rsp_rdata_d;
    end
  end

  assign s_axil_bvalid = (state_q == AXIL_BRESP);
  assign s_axil_bresp  = resp_q;
  assign s_axil_rvalid = (state_q == AXIL_RRESP);
  assign s_axil_rresp  = resp_q;
  assign s_axil_rdata  = rdata_q;
endmodule : amp_csr_axil
