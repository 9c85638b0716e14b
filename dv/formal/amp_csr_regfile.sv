// amp_csr_regfile (formal model): the register file as the crossing sees it, with the module's
// name, parameters and ports, read by the register crossing's proof (csr_xing.sby) in place of
// rtl/csr/amp_csr_regfile.sv; never part of the product. Written from the register unit page,
// "Register file": a pending request is taken in RF_IDLE only while the crossing half runs;
// the access is answered after it by a one-cycle response pulse, at once (a global register)
// or after any number of cycles (a forwarded access); if the crossing half is reset while an
// access is in progress, the access is completed and its response is not given. The answer's
// latency, response code and read data bit 0 are free (the other read data bits are 0): the
// pick_* ports, which the register file does not have, are left unconnected by the design, so
// the proof takes them as unconstrained inputs. The register windows, status inputs and control
// outputs are idle.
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
  output logic           [           8:0] best_nice_o,
  output logic           [           8:0] best_good_o,
  output logic           [   CYCLE_W-1:0] cycle_o,
  output logic                            irq_o,
  // Model only: free choices (unconnected in the design)
  input  logic                            pick_now_i,   // answer in this cycle
  input  logic           [           1:0] pick_resp_i,  // response code
  input  logic                            pick_rdata_i  // read data bit 0
);
  typedef enum logic [1:0] {
    M_IDLE = 2'd0,  // RF_IDLE
    M_BUSY = 2'd1,  // a forwarded access in progress (RF_QREQ, RF_QWAIT)
    M_RESP = 2'd2   // RF_RESP
  } model_state_e;

  model_state_e state_q;
  model_state_e state_d;
  logic take;
  logic abandon_q;
  logic rsp_load;
  logic [1:0] rsp_resp_q;
  logic rsp_rdata_q;
  logic unused;

  assign take = (state_q == M_IDLE) & req_valid_i & half_rst_ni;
  assign rsp_load = (take | (state_q == M_BUSY)) & pick_now_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      M_IDLE: begin
        if (take) begin
          state_d = pick_now_i ? M_RESP : M_BUSY;
        end
      end
      M_BUSY: begin
        if (pick_now_i) begin
          state_d = M_RESP;
        end
      end
      default: begin
        state_d = M_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= M_IDLE;
      abandon_q   <= 1'b0;
      rsp_resp_q  <= AXI_RESP_OKAY;
      rsp_rdata_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_d == M_IDLE) begin
        abandon_q <= 1'b0;
      end else if (!half_rst_ni) begin
        abandon_q <= 1'b1;
      end
      if (rsp_load) begin
        rsp_resp_q  <= pick_resp_i;
        rsp_rdata_q <= pick_rdata_i;
      end
    end
  end

  assign rsp_valid_o = (state_q == M_RESP) & ~abandon_q & half_rst_ni;
  assign rsp_rdata_o = CSR_DATA_W'(rsp_rdata_q);
  assign rsp_resp_o = rsp_resp_q;

  assign qm_csr.req_valid = 1'b0;
  assign qm_csr.req_we = 1'b0;
  assign qm_csr.req_addr = '0;
  assign qm_csr.req_wdata = '0;
  assign qm_csr.req_wstrb = '0;
  assign dbg_csr.req_valid = 1'b0;
  assign dbg_csr.req_we = 1'b0;
  assign dbg_csr.req_addr = '0;
  assign dbg_csr.req_wdata = '0;
  assign dbg_csr.req_wstrb = '0;
  assign enable_o = 1'b0;
  assign best_nice_o = '0;
  assign best_good_o = '0;
  assign cycle_o = '0;
  assign irq_o = 1'b0;
  assign unused = ^{req_we_i, req_addr_i, req_wdata_i, req_wstrb_i, irq_evt_i, qerr_i, idle_i,
                    qm_csr.req_ready, qm_csr.rsp_valid, qm_csr.rsp_rdata, qm_csr.rsp_err,
                    dbg_csr.req_ready, dbg_csr.rsp_valid, dbg_csr.rsp_rdata, dbg_csr.rsp_err};
endmodule : amp_csr_regfile
