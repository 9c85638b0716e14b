// amp_dbg_halt: halt, step and debug reads (register map, "Halt, step and debug reads").
// MODE JOB or BLOCK holds dispatch_halt_o; MODE BLOCK also holds halt on every lane. HALTED
// (a flop): MODE JOB: no job selected for or running in a unit (queue manager) and no
// dispatch offered; MODE BLOCK: every lane reports stopped and no dispatch is offered. A step
// while HALTED pulses dispatch_step_o (JOB) or every lane's step (BLOCK); HALTED then stays 0
// until the stepped job has been dispatched (JOB) or for STEP_GUARD cycles while the lanes
// leave their stop (BLOCK).
// Debug reads: one at a time over the flat request/response arrays (port = target * NUM_CLANES
// + lane for the compression-lane targets, 4 * NUM_CLANES + lane for IHIST); refused (RD_ERR,
// no request) while not HALTED or for a target or lane the configuration does not have.
// Latency: dispatch_halt_o and halt_o one cycle after the DBG_HALT write; a debug read holds
// req_valid until req_ready and ends at the port's rsp_valid.
module amp_dbg_halt
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_CLANES = SRV_NUM_CLANES,
  parameter  int unsigned NUM_ILANES = SRV_NUM_ILANES,
  localparam int unsigned N_RD_PORTS = 4 * NUM_CLANES + NUM_ILANES,
  localparam int unsigned N_LANES    = NUM_CLANES + NUM_ILANES
) (
  input logic clk_i,
  input logic rst_ni,
  // Register strobes and values
  input halt_mode_e mode_i,
  input logic step_i,  // DBG_STEP write of 1
  input logic rd_start_i,  // DBG_RD_CTRL write of 1
  input logic [3:0] rd_target_i,
  input logic [3:0] rd_lane_i,
  input logic [DBG_ADDR_W-1:0] rd_addr_i,
  // Status
  output logic halted_o,
  output logic rd_busy_o,
  output logic rd_err_o,
  output logic [DBG_DATA_W-1:0] rd_data_o,
  // Dispatch activity
  input logic disp_offer_i,  // a dispatch port shows valid
  input logic disp_evt_i,  // queue manager: job dispatched
  input logic jobs_running_i,  // queue manager: jobs in units
  // Queue manager
  output logic dispatch_halt_o,
  output logic dispatch_step_o,
  // Lanes: encoders 0 .. NUM_CLANES-1, then inflate lanes
  output logic lane_halt_o,
  output logic lane_step_o,
  input logic [N_LANES-1:0] lane_stopped_i,
  // Debug read ports
  output logic [N_RD_PORTS-1:0] rd_req_valid_o,
  input logic [N_RD_PORTS-1:0] rd_req_ready_i,
  output logic [DBG_ADDR_W-1:0] rd_req_addr_o,
  input logic [N_RD_PORTS-1:0] rd_rsp_valid_i,
  input logic [N_RD_PORTS-1:0][DBG_DATA_W-1:0] rd_rsp_data_i,
  input logic [N_RD_PORTS-1:0] rd_rsp_err_i
);
  localparam int unsigned PORT_W = $clog2(N_RD_PORTS + 1);
  localparam int unsigned STEP_GUARD = 4;  // cycles for a stepped lane's stopped to fall

  typedef enum logic [1:0] {
    DR_IDLE = 2'd0,  // no read
    DR_REQ  = 2'd1,  // request presented on the selected port
    DR_WAIT = 2'd2   // waiting for the port's response
  } dr_state_e;

  logic       halted_q;
  logic       halted_d;
  logic       step_job;
  logic       step_block;
  logic       job_step_pend_q;
  logic [2:0] guard_q;
  logic       disp_halt_q;
  logic       disp_step_q;
  logic       lane_halt_q;
  logic       lane_step_q;

  // -------------------------------------------------------------------------------------------
  // Running jobs, HALTED, steps
  // -------------------------------------------------------------------------------------------
  assign step_job   = step_i & halted_q & (mode_i == HALT_JOB);
  assign step_block = step_i & halted_q & (mode_i == HALT_BLOCK);

  always_comb begin
    unique case (mode_i)
      HALT_JOB: begin
        halted_d = ~jobs_running_i & ~disp_offer_i & ~job_step_pend_q & ~step_job;
      end
      HALT_BLOCK: begin
        halted_d = (&lane_stopped_i) & ~disp_offer_i & (guard_q == '0) & ~step_block;
      end
      default: halted_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halted_q        <= 1'b0;
      job_step_pend_q <= 1'b0;
      guard_q         <= '0;
      disp_halt_q     <= 1'b0;
      disp_step_q     <= 1'b0;
      lane_halt_q     <= 1'b0;
      lane_step_q     <= 1'b0;
    end else begin
      halted_q <= halted_d;
      // A job step is pending until a job is dispatched or the mode changes.
      if (step_job) begin
        job_step_pend_q <= 1'b1;
      end else if (disp_evt_i || (mode_i != HALT_JOB)) begin
        job_step_pend_q <= 1'b0;
      end
      if (step_block) begin
        guard_q <= 3'(STEP_GUARD);
      end else if (guard_q != '0) begin
        guard_q <= guard_q - 3'd1;
      end
      disp_halt_q <= (mode_i != HALT_RUN);
      disp_step_q <= step_job;
      lane_halt_q <= (mode_i == HALT_BLOCK);
      lane_step_q <= step_block;
    end
  end

  assign dispatch_halt_o = disp_halt_q;
  assign dispatch_step_o = disp_step_q;
  assign lane_halt_o     = lane_halt_q;
  assign lane_step_o     = lane_step_q;
  assign halted_o        = halted_q;

  // -------------------------------------------------------------------------------------------
  // Debug reads
  // -------------------------------------------------------------------------------------------
  dr_state_e                  dr_state_q;
  logic      [    PORT_W-1:0] port_q;
  logic      [    PORT_W-1:0] port_d;
  logic                       sel_ok;
  logic      [DBG_ADDR_W-1:0] addr_q;
  logic                       rd_err_q;
  logic      [DBG_DATA_W-1:0] rd_data_q;
  logic                       start_ok;
  logic                       start_bad;
  logic                       rsp_take;
  logic                       req_take;

  always_comb begin
    sel_ok = 1'b0;
    port_d = '0;
    if (rd_target_i <= 4'(DRT_CHIST)) begin
      sel_ok = (32'(rd_lane_i) < NUM_CLANES);
      port_d = PORT_W'(32'(rd_target_i) * NUM_CLANES + 32'(rd_lane_i));
    end else if (rd_target_i == 4'(DRT_IHIST)) begin
      sel_ok = (32'(rd_lane_i) < NUM_ILANES);
      port_d = PORT_W'(4 * NUM_CLANES + 32'(rd_lane_i));
    end
  end

  assign start_ok = rd_start_i & (dr_state_q == DR_IDLE) & halted_q & sel_ok;
  assign start_bad = rd_start_i & (dr_state_q == DR_IDLE) & ~(halted_q & sel_ok);
  assign req_take = (dr_state_q == DR_REQ) & rd_req_ready_i[port_q];
  assign rsp_take  = ((dr_state_q == DR_REQ) & rd_req_ready_i[port_q] | (dr_state_q == DR_WAIT))
                   & rd_rsp_valid_i[port_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dr_state_q <= DR_IDLE;
      port_q     <= '0;
      rd_err_q   <= 1'b0;
      rd_data_q  <= '0;
    end else begin
      unique case (dr_state_q)
        DR_IDLE: begin
          if (start_ok) begin
            dr_state_q <= DR_REQ;
            port_q     <= port_d;
            rd_err_q   <= 1'b0;
          end else if (start_bad) begin
            rd_err_q <= 1'b1;
          end
        end
        DR_REQ: begin
          if (rsp_take) begin
            dr_state_q <= DR_IDLE;
          end else if (req_take) begin
            dr_state_q <= DR_WAIT;
          end
        end
        DR_WAIT: begin
          if (rsp_take) begin
            dr_state_q <= DR_IDLE;
          end
        end
        default: dr_state_q <= DR_IDLE;
      endcase
      if (rsp_take) begin
        if (rd_rsp_err_i[port_q]) begin
          rd_err_q <= 1'b1;
        end else begin
          rd_data_q <= rd_rsp_data_i[port_q];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_ok) begin
      addr_q <= rd_addr_i;
    end
  end

  always_comb begin
    rd_req_valid_o = '0;
    if (dr_state_q == DR_REQ) begin
      rd_req_valid_o[port_q] = 1'b1;
    end
  end

  assign rd_req_addr_o = addr_q;
  assign rd_busy_o     = (dr_state_q != DR_IDLE);
  assign rd_err_o      = rd_err_q;
  assign rd_data_o     = rd_data_q;
endmodule : amp_dbg_halt
