// amp_csr_regfile: register file and window decode (core_clk). Takes one request at a time from
// the crossing (req_valid_i held until rsp_valid_o pulses), decodes it per the register map and
// either performs a global register access or forwards a mapped queue-window access over
// amp_csr_if to the queue manager (qm_csr) or a mapped debug-window access to the debug and
// performance unit (dbg_csr); unmapped words get DECERR, misaligned accesses, partial strobes
// and writes to read-only registers SLVERR, answered here.
// Latency: a global access is performed in the cycle it is taken and answered the next cycle;
// a forwarded access is answered the cycle after the target's rsp_valid.
// If the crossing's half is reset while an access is in progress (half_rst_ni low), the access
// is completed and its response discarded; a forwarded request is always completed on
// amp_csr_if before the next request is taken.
// Also holds the 64-bit cycle counter (cycle_o), the interrupt status and enable (irq_o from a
// flop), CONTROL.ENABLE (enable_o) and level best's lengths BEST_NICE and BEST_GOOD (read by
// each match lane with its segment command).
module amp_csr_regfile
  import amp_pkg::*;
#(
  parameter int unsigned NUM_QUEUES = SRV_NUM_QUEUES,
  parameter int unsigned NUM_COUNTERS = SRV_NUM_COUNTERS,
  parameter logic [31:0] CONFIG0_WORD = '0,
  parameter logic [31:0] CONFIG1_WORD = '0,
  parameter logic [31:0] CONFIG2_WORD = '0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // State of the core_clk half of the crossing (low: held in reset)
  input  logic                            half_rst_ni,
  // Request from the crossing (held until answered)
  input  logic                            req_valid_i,
  input  logic                            req_we_i,
  input  logic           [CSR_ADDR_W-1:0] req_addr_i,
  input  logic           [CSR_DATA_W-1:0] req_wdata_i,
  input  logic           [CSR_STRB_W-1:0] req_wstrb_i,
  // Response to the crossing (one-cycle pulse)
  output logic                            rsp_valid_o,
  output logic           [CSR_DATA_W-1:0] rsp_rdata_o,
  output logic           [           1:0] rsp_resp_o,
  // Queue-register window
         amp_csr_if.host                  qm_csr,
  // Debug and performance window
         amp_csr_if.host                  dbg_csr,
  // Status inputs
  input  logic           [     IRQ_W-1:0] irq_evt_i,
  input  logic           [MAX_QUEUES-1:0] qerr_i,
  input  logic                            idle_i,
  // Control outputs
  output logic                            enable_o,
  output logic           [           8:0] best_nice_o,  // BEST_NICE.NICE_LEN
  output logic           [           8:0] best_good_o,  // BEST_GOOD.GOOD_LEN
  output logic           [   CYCLE_W-1:0] cycle_o,
  output logic                            irq_o
);
  typedef enum logic [1:0] {
    RF_IDLE  = 2'd0,  // decode a pending request; perform a global access
    RF_RESP  = 2'd1,  // return the registered response
    RF_QREQ  = 2'd2,  // forwarded request presented on amp_csr_if (qm_csr or dbg_csr)
    RF_QWAIT = 2'd3   // waiting for the target's response
  } rf_state_e;

  // Word index (addr[5:2]) of the global registers.
  localparam logic [3:0] W_ID = 4'd0;
  localparam logic [3:0] W_VERSION = 4'd1;
  localparam logic [3:0] W_CONFIG0 = 4'd2;
  localparam logic [3:0] W_CONFIG1 = 4'd3;
  localparam logic [3:0] W_CONFIG2 = 4'd4;
  localparam logic [3:0] W_CONTROL = 4'd5;
  localparam logic [3:0] W_STATUS = 4'd6;
  localparam logic [3:0] W_SCRATCH = 4'd7;
  localparam logic [3:0] W_IRQ_STATUS = 4'd8;
  localparam logic [3:0] W_IRQ_ENABLE = 4'd9;
  localparam logic [3:0] W_QERR_LO = 4'd10;
  localparam logic [3:0] W_QERR_HI = 4'd11;
  localparam logic [3:0] W_CYCLE_LO = 4'd12;
  localparam logic [3:0] W_CYCLE_HI = 4'd13;
  localparam logic [3:0] W_BEST_NICE = 4'd14;
  localparam logic [3:0] W_BEST_GOOD = 4'd15;
  // Reset of BEST_NICE and BEST_GOOD: 258, zlib's level-9 nice_length and max_lazy.
  localparam logic [8:0] BEST_LEN_RESET = 9'd258;
  // Queue block: word index (addr[5:2]) of QHEAD and of the last mapped register (MSI_DATA).
  localparam logic [3:0] QW_HEAD = 4'(QREG_HEAD >> 2);
  localparam logic [3:0] QW_LAST = 4'(QREG_MSI_DATA >> 2);
  localparam logic [3:0] QBLOCK_PAGE = 4'(QREG_BASE >> 12);
  localparam logic [MAX_QUEUES-1:0] QUEUE_MASK = MAX_QUEUES'((65'd1 << NUM_QUEUES) - 65'd1);
  localparam logic [CSR_STRB_W-1:0] STRB_ALL = '1;
  localparam logic [3:0] DBLOCK_PAGE = 4'(DBG_BASE >> 12);

  rf_state_e                  state_q;
  rf_state_e                  state_d;
  logic                       abandon_q;
  // Decode of the pending request
  logic                       take;
  logic      [           3:0] word;
  logic                       global_hit;
  logic                       queue_hit;
  logic                       dbg_hit;
  logic                       dbg_ro;
  logic                       fwd_dbg_q;
  logic                       fwd_req_ready;
  logic                       fwd_rsp_valid;
  logic      [CSR_DATA_W-1:0] fwd_rsp_rdata;
  logic                       fwd_rsp_err;
  logic                       global_ro;
  logic                       misaligned;
  logic                       bad_strb;
  logic                       ro_write;
  logic      [           1:0] resp_code;
  logic                       forward;
  logic                       local_ok;
  logic                       local_wr;
  logic                       local_rd;
  // Forwarded request
  logic                       q_we_q;
  logic      [CSR_ADDR_W-1:0] q_addr_q;
  logic      [CSR_DATA_W-1:0] q_wdata_q;
  // Response registers
  logic      [CSR_DATA_W-1:0] rsp_rdata_q;
  logic      [           1:0] rsp_resp_q;
  logic                       rsp_load;
  logic      [CSR_DATA_W-1:0] rsp_rdata_d;
  logic      [           1:0] rsp_resp_d;
  logic                       q_rsp_take;
  // Global registers
  logic                       enable_q;
  logic      [CSR_DATA_W-1:0] scratch_q;
  logic      [     IRQ_W-1:0] irq_status_q;
  logic      [     IRQ_W-1:0] irq_status_d;
  logic      [     IRQ_W-1:0] irq_clear;
  logic      [     IRQ_W-1:0] irq_enable_q;
  logic      [           8:0] best_nice_q;
  logic      [           8:0] best_good_q;
  logic                       irq_q;
  logic      [          31:0] cycle_lo_q;
  logic      [          31:0] cycle_hi_q;
  logic                       cycle_lo_wrap_q;
  logic      [          31:0] cycle_hi_snap_q;
  logic      [MAX_QUEUES-1:0] qerr_masked;
  logic      [CSR_DATA_W-1:0] global_rdata;

  // -------------------------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------------------------
  // A request is taken only while the crossing half runs: in the first cycle of its reset the
  // crossing's pending flag may still be high.
  assign take = (state_q == RF_IDLE) & req_valid_i & half_rst_ni;
  assign word = req_addr_i[5:2];

  always_comb begin
    // The global block fills its 16 words (0x0000 .. 0x003C): every word is mapped.
    global_hit = (req_addr_i[15:6] == '0);
    queue_hit  = (req_addr_i[15:12] == QBLOCK_PAGE) & (32'(req_addr_i[11:6]) < NUM_QUEUES);
    queue_hit  = queue_hit & (word <= QW_LAST);
  end

  // Debug window: the words the register map lists (counter words of n < NUM_COUNTERS).
  // w: the word address, byte offset bits 11:2 within the window.
  function automatic logic dbg_mapped(input logic [11:2] w);
    if (w[11:10] == 2'b01) begin
      return 32'(w[9:2]) < NUM_COUNTERS;
    end else if (w[11:10] == 2'b10) begin
      return 32'(w[9:3]) < NUM_COUNTERS;
    end else if (w[11:10] == 2'b11) begin
      return 1'b0;
    end
    unique case ({
      w, 2'b00
    })
      DREG_PERF_CTRL[11:0], DREG_PERF_INFO[11:0], DREG_PERF_OVF_LO[11:0], DREG_PERF_OVF_HI[11:0],
      DREG_JTRACE_BASE_LO[11:0], DREG_JTRACE_BASE_HI[11:0], DREG_JTRACE_SIZE[11:0],
      DREG_JTRACE_HEAD[11:0], DREG_JTRACE_CTRL[11:0], DREG_JTRACE_DROPS[11:0],
      DREG_TRACE_CTRL[11:0], DREG_TRACE_TRIG[11:0], DREG_TRACE_TRIG_ID[11:0], DREG_TRACE_POST[11:0],
      DREG_TRACE_STATUS[11:0], DREG_TRACE_RD_IDX[11:0], DREG_TRACE_RD_LO[11:0],
      DREG_TRACE_RD_HI[11:0], DREG_DBG_HALT[11:0], DREG_DBG_STEP[11:0], DREG_DBG_STATUS[11:0],
      DREG_DBG_RD_SEL[11:0], DREG_DBG_RD_ADDR[11:0], DREG_DBG_RD_CTRL[11:0],
      DREG_DBG_RD_DATA_LO[11:0], DREG_DBG_RD_DATA_HI[11:0]:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic dbg_read_only(input logic [11:2] w);
    unique case ({
      w, 2'b00
    })
      DREG_PERF_INFO[11:0], DREG_JTRACE_HEAD[11:0], DREG_JTRACE_DROPS[11:0],
      DREG_TRACE_STATUS[11:0], DREG_TRACE_RD_LO[11:0], DREG_TRACE_RD_HI[11:0],
      DREG_DBG_STATUS[11:0], DREG_DBG_RD_DATA_LO[11:0], DREG_DBG_RD_DATA_HI[11:0]:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign dbg_hit = (req_addr_i[15:12] == DBLOCK_PAGE) & dbg_mapped(req_addr_i[11:2]);
  assign dbg_ro  = dbg_read_only(req_addr_i[11:2]);

  always_comb begin
    unique case (word)
      W_CONTROL, W_SCRATCH, W_IRQ_STATUS, W_IRQ_ENABLE, W_BEST_NICE, W_BEST_GOOD: global_ro = 1'b0;
      default: global_ro = 1'b1;
    endcase
  end

  assign misaligned = (req_addr_i[1:0] != 2'b00);
  assign bad_strb   = req_we_i & (req_wstrb_i != STRB_ALL);
  assign ro_write   = req_we_i & (global_hit ? global_ro : dbg_hit ? dbg_ro : (word == QW_HEAD));

  always_comb begin
    if (!global_hit && !queue_hit && !dbg_hit) begin
      resp_code = AXI_RESP_DECERR;
    end else if (misaligned || bad_strb || ro_write) begin
      resp_code = AXI_RESP_SLVERR;
    end else begin
      resp_code = AXI_RESP_OKAY;
    end
  end

  assign forward = take & (queue_hit | dbg_hit) & (resp_code == AXI_RESP_OKAY);
  assign local_ok = take & global_hit & (resp_code == AXI_RESP_OKAY);
  assign local_wr = local_ok & req_we_i;
  assign local_rd = local_ok & ~req_we_i;

  // -------------------------------------------------------------------------------------------
  // Access state
  // -------------------------------------------------------------------------------------------
  // The forwarded target: the queue manager or the debug and performance unit.
  assign fwd_req_ready = fwd_dbg_q ? dbg_csr.req_ready : qm_csr.req_ready;
  assign fwd_rsp_valid = fwd_dbg_q ? dbg_csr.rsp_valid : qm_csr.rsp_valid;
  assign fwd_rsp_rdata = fwd_dbg_q ? dbg_csr.rsp_rdata : qm_csr.rsp_rdata;
  assign fwd_rsp_err = fwd_dbg_q ? dbg_csr.rsp_err : qm_csr.rsp_err;

  assign q_rsp_take = ((state_q == RF_QREQ) & fwd_req_ready | (state_q == RF_QWAIT))
                    & fwd_rsp_valid;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RF_IDLE: begin
        if (forward) begin
          state_d = RF_QREQ;
        end else if (take) begin
          state_d = RF_RESP;
        end
      end
      RF_QREQ: begin
        if (q_rsp_take) begin
          state_d = RF_RESP;
        end else if (fwd_req_ready) begin
          state_d = RF_QWAIT;
        end
      end
      RF_QWAIT: begin
        if (q_rsp_take) begin
          state_d = RF_RESP;
        end
      end
      RF_RESP: begin
        state_d = RF_IDLE;
      end
      default: begin
        state_d = RF_IDLE;
      end
    endcase
  end

  // Response of the access: local (decode result, read data) or from the queue manager.
  always_comb begin
    rsp_load    = 1'b0;
    rsp_resp_d  = resp_code;
    rsp_rdata_d = '0;
    if (take && !forward) begin
      rsp_load = 1'b1;
      if (local_rd) begin
        rsp_rdata_d = global_rdata;
      end
    end else if (q_rsp_take) begin
      rsp_load   = 1'b1;
      rsp_resp_d = fwd_rsp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      if (!q_we_q && !fwd_rsp_err) begin
        rsp_rdata_d = fwd_rsp_rdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= RF_IDLE;
      abandon_q  <= 1'b0;
      rsp_resp_q <= AXI_RESP_OKAY;
      fwd_dbg_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (forward) begin
        fwd_dbg_q <= dbg_hit;
      end
      if (state_d == RF_IDLE) begin
        abandon_q <= 1'b0;
      end else if (!half_rst_ni) begin
        abandon_q <= 1'b1;
      end
      if (rsp_load) begin
        rsp_resp_q <= rsp_resp_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_rdata_q <= rsp_rdata_d;
    end
    if (forward) begin
      q_we_q    <= req_we_i;
      q_addr_q  <= req_addr_i;
      q_wdata_q <= req_wdata_i;
    end
  end

  assign rsp_valid_o       = (state_q == RF_RESP) & ~abandon_q & half_rst_ni;
  assign rsp_rdata_o       = rsp_rdata_q;
  assign rsp_resp_o        = rsp_resp_q;

  // Forwarded request; only full-strobe accesses are forwarded.
  assign qm_csr.req_valid  = (state_q == RF_QREQ) & ~fwd_dbg_q;
  assign qm_csr.req_we     = q_we_q;
  assign qm_csr.req_addr   = q_addr_q;
  assign qm_csr.req_wdata  = q_wdata_q;
  assign qm_csr.req_wstrb  = STRB_ALL;
  assign dbg_csr.req_valid = (state_q == RF_QREQ) & fwd_dbg_q;
  assign dbg_csr.req_we    = q_we_q;
  assign dbg_csr.req_addr  = q_addr_q;
  assign dbg_csr.req_wdata = q_wdata_q;
  assign dbg_csr.req_wstrb = STRB_ALL;

  // -------------------------------------------------------------------------------------------
  // Global registers
  // -------------------------------------------------------------------------------------------
  assign qerr_masked       = qerr_i & QUEUE_MASK;

  always_comb begin
    unique case (word)
      W_ID:         global_rdata = AMP_ID_VALUE;
      W_VERSION:    global_rdata = AMP_VERSION_VALUE;
      W_CONFIG0:    global_rdata = CONFIG0_WORD;
      W_CONFIG1:    global_rdata = CONFIG1_WORD;
      W_CONFIG2:    global_rdata = CONFIG2_WORD;
      W_CONTROL:    global_rdata = 32'(enable_q);
      W_STATUS:     global_rdata = 32'(idle_i);
      W_SCRATCH:    global_rdata = scratch_q;
      W_IRQ_STATUS: global_rdata = 32'(irq_status_q);
      W_IRQ_ENABLE: global_rdata = 32'(irq_enable_q);
      W_QERR_LO:    global_rdata = qerr_masked[31:0];
      W_QERR_HI:    global_rdata = qerr_masked[63:32];
      W_CYCLE_LO:   global_rdata = cycle_lo_q;
      W_CYCLE_HI:   global_rdata = cycle_hi_snap_q;
      W_BEST_NICE:  global_rdata = 32'(best_nice_q);
      W_BEST_GOOD:  global_rdata = 32'(best_good_q);
      default:      global_rdata = '0;
    endcase
  end

  // Interrupt status: a source event wins over a clear in the same cycle.
  assign irq_clear = (local_wr && (word == W_IRQ_STATUS)) ? req_wdata_i[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_evt_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      scratch_q       <= '0;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      best_nice_q     <= BEST_LEN_RESET;
      best_good_q     <= BEST_LEN_RESET;
      irq_q           <= 1'b0;
      cycle_hi_snap_q <= '0;
    end else begin
      if (local_wr && (word == W_CONTROL)) begin
        enable_q <= req_wdata_i[0];
      end
      if (local_wr && (word == W_SCRATCH)) begin
        scratch_q <= req_wdata_i;
      end
      if (local_wr && (word == W_IRQ_ENABLE)) begin
        irq_enable_q <= req_wdata_i[IRQ_W-1:0];
      end
      if (local_wr && (word == W_BEST_NICE)) begin
        best_nice_q <= req_wdata_i[8:0];
      end
      if (local_wr && (word == W_BEST_GOOD)) begin
        best_good_q <= req_wdata_i[8:0];
      end
      if (local_rd && (word == W_CYCLE_LO)) begin
        cycle_hi_snap_q <= cycle_hi_q;
      end
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // Cycle counter: the high half increments in the cycle the low half wraps, known one cycle
  // early from a registered compare, so no 64-bit carry chain is in one cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_lo_q      <= '0;
      cycle_hi_q      <= '0;
      cycle_lo_wrap_q <= 1'b0;
    end else begin
      cycle_lo_q      <= cycle_lo_q + 32'd1;
      cycle_lo_wrap_q <= (cycle_lo_q == 32'hFFFF_FFFE);
      if (cycle_lo_wrap_q) begin
        cycle_hi_q <= cycle_hi_q + 32'd1;
      end
    end
  end

  assign enable_o = enable_q;
  assign best_nice_o = best_nice_q;
  assign best_good_o = best_good_q;
  assign cycle_o  = {cycle_hi_q, cycle_lo_q};
  assign irq_o    = irq_q;
endmodule : amp_csr_regfile
