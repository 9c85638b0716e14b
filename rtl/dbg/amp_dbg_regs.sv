// amp_dbg_regs: register block of the debug and performance window (register map, "Debug and
// performance block"). Takes one request at a time from amp_csr_if (the register file has
// already decoded the window: only mapped words, aligned, full strobes, no read-only writes
// arrive), holds the configuration registers, sends write strobes to the other parts and
// answers with one rsp_valid pulse.
// Latency: rsp_valid 1 cycle after the request handshake; 5 cycles for a PERF_CNT read (shadow
// read in amp_dbg_perf), 2 cycles for a TRACE_RD_LO read (ring RAM read).
// rsp_err only for a DBG_HALT write with MODE 3 (no effect).
module amp_dbg_regs
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_COUNTERS = SRV_NUM_COUNTERS,
  parameter  int unsigned TRACE_DEPTH  = SRV_TRACE_DEPTH,
  localparam int unsigned IDX_W        = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1,
  localparam int unsigned TPTR_W       = $clog2(TRACE_DEPTH)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // Register window
         amp_csr_if.target                                   csr,
  // Counters
  output logic                                               freeze_o,
  output logic                                               snapshot_o,
  output logic                                               clear_o,
  output logic                                               sel_we_o,
  output logic             [       IDX_W-1:0]                sel_idx_o,
  output logic             [   EVT_SEL_W-1:0]                sel_wdata_o,
  output logic                                               load_o,
  output logic             [       IDX_W-1:0]                load_idx_o,
  output logic             [            63:0]                load_value_o,
  output logic             [NUM_COUNTERS-1:0]                ovf_clr_o,
  output logic                                               cnt_rd_o,
  output logic             [       IDX_W-1:0]                cnt_rd_idx_o,
  input  logic                                               cnt_rd_valid_i,
  input  logic             [            63:0]                cnt_rd_value_i,
  input  logic             [NUM_COUNTERS-1:0][EVT_SEL_W-1:0] sel_i,
  input  logic             [NUM_COUNTERS-1:0]                ovf_i,
  // Job trace
  output logic             [  AXI_ADDR_W-1:0]                jt_base_o,
  output logic             [             3:0]                jt_size_o,
  output logic                                               jt_size_we_o,
  output logic                                               jt_enable_o,
  input  logic             [            15:0]                jt_head_i,
  input  logic             [            15:0]                jt_drops_i,
  // Event trace
  output logic                                               tr_enable_o,
  output logic                                               tr_arm_o,
  output logic             [             1:0]                tr_kind_o,
  output logic             [       QID_W-1:0]                tr_qid_o,
  output logic             [            31:0]                tr_id_o,
  output logic             [            15:0]                tr_post_o,
  input  logic                                               tr_armed_i,
  input  logic                                               tr_triggered_i,
  input  logic                                               tr_stopped_i,
  input  logic                                               tr_wrapped_i,
  input  logic             [      TPTR_W-1:0]                tr_wptr_i,
  output logic                                               tr_rd_o,
  output logic             [      TPTR_W-1:0]                tr_rd_idx_o,
  input  logic                                               tr_rd_valid_i,
  input  logic             [            63:0]                tr_rd_data_i,
  // Halt, step, debug reads
  output halt_mode_e                                         mode_o,
  output logic                                               step_o,
  output logic                                               rd_start_o,
  output logic             [             3:0]                rd_target_o,
  output logic             [             3:0]                rd_lane_o,
  output logic             [  DBG_ADDR_W-1:0]                rd_addr_o,
  input  logic                                               halted_i,
  input  logic                                               rd_busy_i,
  input  logic                                               rd_err_i,
  input  logic             [  DBG_DATA_W-1:0]                rd_data_i
);
  localparam int unsigned OVF_W = 64;

  typedef enum logic [1:0] {
    DR_IDLE = 2'd0,  // take a request
    DR_RESP = 2'd1,  // rsp_valid from the response registers
    DR_CNT  = 2'd2,  // waiting for a counter shadow read
    DR_TRC  = 2'd3   // waiting for a trace entry read
  } dreg_state_e;

  dreg_state_e                  state_q;
  logic                         take;
  logic        [          11:0] off;
  logic                         is_sel;
  logic                         is_cnt;
  logic                         cnt_hi;
  logic        [     IDX_W-1:0] cnt_idx;
  logic                         wr;
  logic                         rd;
  logic        [          31:0] wdata;
  logic                         rsp_err_d;
  logic        [          31:0] rdata_d;
  logic        [          31:0] rsp_rdata_q;
  logic                         rsp_err_q;
  logic                         cnt_hi_q;

  // Configuration registers
  logic                         freeze_q;
  logic        [          47:6] jt_base_q;
  logic        [           3:0] jt_size_q;
  logic                         jt_en_q;
  logic                         tr_en_q;
  logic        [           1:0] tr_kind_q;
  logic        [     QID_W-1:0] tr_qid_q;
  logic        [          31:0] tr_id_q;
  logic        [          15:0] tr_post_q;
  logic        [          15:0] tr_idx_q;
  logic        [          31:0] tr_hi_q;
  halt_mode_e                   mode_q;
  logic        [           3:0] rd_target_q;
  logic        [           3:0] rd_lane_q;
  logic        [DBG_ADDR_W-1:0] rd_addr_q;
  logic        [          31:0] held_lo_q;
  logic        [     OVF_W-1:0] ovf_ext;

  // -------------------------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------------------------
  assign take    = (state_q == DR_IDLE) & csr.req_valid;
  assign off     = csr.req_addr[11:0];
  assign is_sel  = (off[11:10] == 2'b01);
  assign is_cnt  = (off[11:10] == 2'b10);
  assign cnt_hi  = off[2];
  assign cnt_idx = is_sel ? IDX_W'(off[9:2]) : IDX_W'(off[9:3]);
  assign wr      = take & csr.req_we;
  assign rd      = take & ~csr.req_we;
  assign wdata   = csr.req_wdata;

  function automatic logic hit(input logic [11:0] a, input logic [11:0] reg_off);
    return a == reg_off;
  endfunction

  assign rsp_err_d    = wr & hit(off, DREG_DBG_HALT[11:0]) & (wdata[1:0] == 2'b11);

  // -------------------------------------------------------------------------------------------
  // Write strobes
  // -------------------------------------------------------------------------------------------
  assign snapshot_o   = wr & hit(off, DREG_PERF_CTRL[11:0]) & wdata[1];
  assign clear_o      = wr & hit(off, DREG_PERF_CTRL[11:0]) & wdata[2];
  assign sel_we_o     = wr & is_sel;
  assign sel_idx_o    = cnt_idx;
  assign sel_wdata_o  = wdata[EVT_SEL_W-1:0];
  assign load_o       = wr & is_cnt & cnt_hi;
  assign load_idx_o   = cnt_idx;
  assign load_value_o = {wdata, held_lo_q};
  assign cnt_rd_o     = rd & is_cnt;
  assign cnt_rd_idx_o = cnt_idx;
  assign jt_size_we_o = wr & hit(off, DREG_JTRACE_SIZE[11:0]);
  assign tr_arm_o     = wr & hit(off, DREG_TRACE_CTRL[11:0]) & wdata[1];
  assign tr_rd_o      = rd & hit(off, DREG_TRACE_RD_LO[11:0]);
  assign tr_rd_idx_o  = TPTR_W'(tr_idx_q);
  assign step_o       = wr & hit(off, DREG_DBG_STEP[11:0]) & wdata[0];
  assign rd_start_o   = wr & hit(off, DREG_DBG_RD_CTRL[11:0]) & wdata[0];

  always_comb begin
    ovf_clr_o = '0;
    if (wr && hit(off, DREG_PERF_OVF_LO[11:0])) begin
      ovf_clr_o = NUM_COUNTERS'(OVF_W'(wdata));
    end else if (wr && hit(off, DREG_PERF_OVF_HI[11:0])) begin
      ovf_clr_o = NUM_COUNTERS'(OVF_W'(wdata) << 32);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      freeze_q    <= 1'b0;
      jt_base_q   <= '0;
      jt_size_q   <= '0;
      jt_en_q     <= 1'b0;
      tr_en_q     <= 1'b0;
      tr_kind_q   <= '0;
      tr_qid_q    <= '0;
      tr_id_q     <= '0;
      tr_post_q   <= '0;
      tr_idx_q    <= '0;
      mode_q      <= HALT_RUN;
      rd_target_q <= '0;
      rd_lane_q   <= '0;
      rd_addr_q   <= '0;
      held_lo_q   <= '0;
    end else if (wr) begin
      if (hit(off, DREG_PERF_CTRL[11:0])) freeze_q <= wdata[0];
      if (hit(off, DREG_JTRACE_BASE_LO[11:0])) jt_base_q[31:6] <= wdata[31:6];
      if (hit(off, DREG_JTRACE_BASE_HI[11:0])) jt_base_q[47:32] <= wdata[15:0];
      if (hit(off, DREG_JTRACE_SIZE[11:0])) jt_size_q <= wdata[3:0];
      if (hit(off, DREG_JTRACE_CTRL[11:0])) jt_en_q <= wdata[0];
      if (hit(off, DREG_TRACE_CTRL[11:0])) tr_en_q <= wdata[0];
      if (hit(off, DREG_TRACE_TRIG[11:0])) begin
        tr_kind_q <= wdata[1:0];
        tr_qid_q  <= wdata[13:8];
      end
      if (hit(off, DREG_TRACE_TRIG_ID[11:0])) tr_id_q <= wdata;
      if (hit(off, DREG_TRACE_POST[11:0])) tr_post_q <= wdata[15:0];
      if (hit(off, DREG_TRACE_RD_IDX[11:0])) tr_idx_q <= wdata[15:0];
      if (hit(off, DREG_DBG_HALT[11:0]) && (wdata[1:0] != 2'b11))
        mode_q <= halt_mode_e'(wdata[1:0]);
      if (hit(off, DREG_DBG_RD_SEL[11:0])) begin
        rd_target_q <= wdata[3:0];
        rd_lane_q   <= wdata[11:8];
      end
      if (hit(off, DREG_DBG_RD_ADDR[11:0])) rd_addr_q <= wdata[DBG_ADDR_W-1:0];
      if (is_cnt && !cnt_hi) held_lo_q <= wdata;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Read data of the registers answered in one cycle
  // -------------------------------------------------------------------------------------------
  assign ovf_ext = OVF_W'(ovf_i);

  always_comb begin
    rdata_d = '0;
    if (is_sel) begin
      rdata_d = 32'(sel_i[cnt_idx]);
    end else begin
      unique case (off)
        DREG_PERF_CTRL[11:0]: rdata_d = 32'(freeze_q);
        DREG_PERF_INFO[11:0]: rdata_d = {8'd0, 16'(TRACE_DEPTH), 8'(NUM_COUNTERS)};
        DREG_PERF_OVF_LO[11:0]: rdata_d = ovf_ext[31:0];
        DREG_PERF_OVF_HI[11:0]: rdata_d = ovf_ext[63:32];
        DREG_JTRACE_BASE_LO[11:0]: rdata_d = {jt_base_q[31:6], 6'd0};
        DREG_JTRACE_BASE_HI[11:0]: rdata_d = {16'd0, jt_base_q[47:32]};
        DREG_JTRACE_SIZE[11:0]: rdata_d = 32'(jt_size_q);
        DREG_JTRACE_HEAD[11:0]: rdata_d = 32'(jt_head_i);
        DREG_JTRACE_CTRL[11:0]: rdata_d = 32'(jt_en_q);
        DREG_JTRACE_DROPS[11:0]: rdata_d = 32'(jt_drops_i);
        DREG_TRACE_CTRL[11:0]: rdata_d = {30'd0, tr_armed_i, tr_en_q};
        DREG_TRACE_TRIG[11:0]: rdata_d = {18'd0, tr_qid_q, 6'd0, tr_kind_q};
        DREG_TRACE_TRIG_ID[11:0]: rdata_d = tr_id_q;
        DREG_TRACE_POST[11:0]: rdata_d = 32'(tr_post_q);
        DREG_TRACE_STATUS[11:0]: begin
          rdata_d = {16'(tr_wptr_i), 13'd0, tr_wrapped_i, tr_stopped_i, tr_triggered_i};
        end
        DREG_TRACE_RD_IDX[11:0]: rdata_d = 32'(tr_idx_q);
        DREG_TRACE_RD_HI[11:0]: rdata_d = tr_hi_q;
        DREG_DBG_HALT[11:0]: rdata_d = 32'(mode_q);
        DREG_DBG_STATUS[11:0]: rdata_d = {29'd0, rd_err_i, rd_busy_i, halted_i};
        DREG_DBG_RD_SEL[11:0]: rdata_d = {20'd0, rd_lane_q, 4'd0, rd_target_q};
        DREG_DBG_RD_ADDR[11:0]: rdata_d = 32'(rd_addr_q);
        DREG_DBG_RD_DATA_LO[11:0]: rdata_d = rd_data_i[31:0];
        DREG_DBG_RD_DATA_HI[11:0]: rdata_d = rd_data_i[63:32];
        default: rdata_d = '0;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Access state and response
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= DR_IDLE;
      rsp_err_q <= 1'b0;
      tr_hi_q   <= '0;
    end else begin
      unique case (state_q)
        DR_IDLE: begin
          if (cnt_rd_o) begin
            state_q <= DR_CNT;
          end else if (tr_rd_o) begin
            state_q <= DR_TRC;
          end else if (take) begin
            state_q <= DR_RESP;
          end
          if (take) begin
            rsp_err_q <= rsp_err_d;
          end
        end
        DR_CNT: begin
          if (cnt_rd_valid_i) begin
            state_q <= DR_RESP;
          end
        end
        DR_TRC: begin
          if (tr_rd_valid_i) begin
            state_q <= DR_RESP;
            tr_hi_q <= tr_rd_data_i[63:32];
          end
        end
        DR_RESP: begin
          state_q <= DR_IDLE;
        end
        default: state_q <= DR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      rsp_rdata_q <= csr.req_we ? 32'd0 : rdata_d;
      cnt_hi_q    <= cnt_hi;
    end else if (state_q == DR_CNT && cnt_rd_valid_i) begin
      rsp_rdata_q <= cnt_hi_q ? cnt_rd_value_i[63:32] : cnt_rd_value_i[31:0];
    end else if (state_q == DR_TRC && tr_rd_valid_i) begin
      rsp_rdata_q <= tr_rd_data_i[31:0];
    end
  end

  assign csr.req_ready = (state_q == DR_IDLE);
  assign csr.rsp_valid = (state_q == DR_RESP);
  assign csr.rsp_rdata = rsp_rdata_q;
  assign csr.rsp_err   = rsp_err_q;

  assign freeze_o      = freeze_q;
  assign jt_base_o     = {jt_base_q, 6'd0};
  assign jt_size_o     = jt_size_q;
  assign jt_enable_o   = jt_en_q;
  assign tr_enable_o   = tr_en_q;
  assign tr_kind_o     = tr_kind_q;
  assign tr_qid_o      = tr_qid_q;
  assign tr_id_o       = tr_id_q;
  assign tr_post_o     = tr_post_q;
  assign mode_o        = mode_q;
  assign rd_target_o   = rd_target_q;
  assign rd_lane_o     = rd_lane_q;
  assign rd_addr_o     = rd_addr_q;

  logic unused_req;
  assign unused_req = ^{csr.req_addr[15:12], csr.req_addr[1:0], csr.req_wstrb};
endmodule : amp_dbg_regs
