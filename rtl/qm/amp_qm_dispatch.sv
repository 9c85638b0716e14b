// amp_qm_dispatch: job dispatch of the queue manager.
// Port 0 is the compress port (segment scheduler), ports 1 .. NUM_ILANES the inflate lanes. Each
// port has an output register (valid, tag, queue, descriptor) held until ready. D0: a round robin
// over the cache entries picks a dispatchable entry whose port kind has a free register (the
// compress register empty; for decompress the lowest lane whose register is empty and whose
// ready, meaning lane free, is high) and reserves that register. D1: descriptor RAM read. D2: the
// register is loaded and valid rises. The port handshake moves the entry to running (run_o).
// One dispatch per cycle; a register waiting for ready blocks only its own port.
// Latency: 3 cycles from a dispatchable entry to valid.
module amp_qm_dispatch
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  parameter  int unsigned NUM_ILANES = 2,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned NPORT      = 1 + NUM_ILANES
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Cache: candidates and entry queues
  input  logic  [ NENT-1:0]             disp_ok_i,
  input  logic  [ NENT-1:0]             disp_comp_i,
  input  logic  [ NENT-1:0][QIDX_W-1:0] ent_queue_i,
  output logic                          take_o,
  output logic  [TAG_W-1:0]             take_tag_o,
  output logic  [ NENT-1:0]             run_o,
  // Descriptor RAM read
  output logic                          desc_re_o,
  output logic  [TAG_W-1:0]             desc_raddr_o,
  input  desc_t                         desc_rdata_i,
  // Job ports: 0 compress, 1 + l inflate lane l
  output logic  [NPORT-1:0]             job_valid_o,
  input  logic  [NPORT-1:0]             job_ready_i,
  output logic  [NPORT-1:0][ TAG_W-1:0] job_tag_o,
  output logic  [NPORT-1:0][ QID_W-1:0] job_queue_o,
  output desc_t [NPORT-1:0]             job_desc_o
);
  // Parameter checks at elaboration
  if (NUM_ILANES < 1 || NUM_ILANES > 4) begin : g_check_ilanes
    $error("amp_qm_dispatch: NUM_ILANES must be 1 to 4");
  end

  localparam int unsigned PORT_W = $clog2(NPORT);

  // Port registers
  logic  [     NPORT-1:0]             slot_valid_q;
  logic  [     NPORT-1:0]             slot_pend_q;
  logic  [     NPORT-1:0][ TAG_W-1:0] slot_tag_q;
  logic  [     NPORT-1:0][QIDX_W-1:0] slot_queue_q;
  desc_t [     NPORT-1:0]             slot_desc_q;
  logic  [     NPORT-1:0]             slot_fire;
  // D0
  logic                               comp_free;
  logic  [NUM_ILANES-1:0]             lane_free;
  logic  [    PORT_W-1:0]             lane_port;
  logic  [      NENT-1:0]             arb_req;
  logic  [      NENT-1:0]             arb_gnt;
  logic  [     TAG_W-1:0]             arb_idx;
  logic                               arb_valid;
  logic  [    PORT_W-1:0]             d0_port;
  // D1, D2
  logic                               d1_valid_q;
  logic  [     TAG_W-1:0]             d1_tag_q;
  logic  [    PORT_W-1:0]             d1_port_q;
  logic                               d2_valid_q;
  logic  [     TAG_W-1:0]             d2_tag_q;
  logic  [    PORT_W-1:0]             d2_port_q;
  logic  [    QIDX_W-1:0]             d2_queue_q;

  // ---------------------------------------------------------------------------------------------
  // D0: selection
  // ---------------------------------------------------------------------------------------------
  assign comp_free = ~slot_valid_q[0] & ~slot_pend_q[0];

  always_comb begin
    for (int unsigned l = 0; l < NUM_ILANES; l++) begin
      lane_free[l] = ~slot_valid_q[1+l] & ~slot_pend_q[1+l] & job_ready_i[1+l];
    end
  end

  always_comb begin
    lane_port = PORT_W'(1);
    for (int l = NUM_ILANES - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        lane_port = PORT_W'(1 + l);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      arb_req[e] = disp_ok_i[e] & (disp_comp_i[e] ? comp_free : (lane_free != '0));
    end
  end

  amp_rr_arb #(
    .N(NENT)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (arb_req),
    .advance_i  (arb_valid),
    .gnt_o      (arb_gnt),
    .gnt_idx_o  (arb_idx),
    .gnt_valid_o(arb_valid)
  );

  assign d0_port      = disp_comp_i[arb_idx] ? PORT_W'(0) : lane_port;
  assign take_o       = arb_valid;
  assign take_tag_o   = arb_idx;

  // ---------------------------------------------------------------------------------------------
  // D1: descriptor read; D2: port register load
  // ---------------------------------------------------------------------------------------------
  assign desc_re_o    = d1_valid_q;
  assign desc_raddr_o = d1_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= arb_valid;
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_valid) begin
      d1_tag_q  <= arb_idx;
      d1_port_q <= d0_port;
    end
    if (d1_valid_q) begin
      d2_tag_q   <= d1_tag_q;
      d2_port_q  <= d1_port_q;
      d2_queue_q <= ent_queue_i[d1_tag_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------------------------
  assign slot_fire = slot_valid_q & job_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_pend_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NPORT; p++) begin
        if (arb_valid && d0_port == PORT_W'(p)) begin
          slot_pend_q[p] <= 1'b1;
        end else if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
          slot_pend_q[p] <= 1'b0;
        end
        if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
          slot_valid_q[p] <= 1'b1;
        end else if (slot_fire[p]) begin
          slot_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (d2_valid_q && d2_port_q == PORT_W'(p)) begin
        slot_tag_q[p]   <= d2_tag_q;
        slot_queue_q[p] <= d2_queue_q;
        slot_desc_q[p]  <= desc_rdata_i;
      end
    end
  end

  always_comb begin
    run_o = '0;
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (slot_fire[p]) begin
        run_o[slot_tag_q[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NPORT; p++) begin
      job_valid_o[p] = slot_valid_q[p];
      job_tag_o[p]   = slot_tag_q[p];
      job_queue_o[p] = QID_W'(slot_queue_q[p]);
      job_desc_o[p]  = slot_desc_q[p];
    end
  end
endmodule : amp_qm_dispatch
