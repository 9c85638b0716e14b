// amp_tokbuf_taper: zone state at a segment's first token (token buffer, block-close taper).
// On load_i it takes the segment's length len; step 1 registers u = len - 1 (the distance of
// the segment's first byte from its last), u - TAPER_Z2 and whether len is zero; step 2
// registers the first byte's zone (compares of u with the zone bounds, a shift) and the bytes
// from the segment's start to the next zone (u + 1 minus the zone's lower bound: the low
// TAPER_SHIFT bits of u - TAPER_Z2 plus one in the periodic zones, a small subtract below
// TAPER_Z2). The result holds until the next load_i.
// Handshakes: load_i starts the steps (a new load_i restarts them); ready_o is high from the
// third cycle after load_i until the next load_i. Latency: three cycles.
module amp_tokbuf_taper
  import amp_pkg::*;
  import amp_tokbuf_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // Segment length (bytes that produce tokens), taken on load_i
  input  logic                    load_i,
  input  logic        [LEN_W-1:0] len_i,
  // Zone state at the segment's first token
  output logic                    ready_o,
  output taper_init_t             init_o
);
  localparam int unsigned STEP_W = 2;
  localparam logic [STEP_W-1:0] STEP_DONE = STEP_W'(2);
  localparam logic [LEN_W-1:0] Z0 = LEN_W'(TAPER_Z0);
  localparam logic [LEN_W-1:0] Z1 = LEN_W'(TAPER_Z1);
  localparam logic [LEN_W-1:0] Z2 = LEN_W'(TAPER_Z2);

  if (!((TAPER_Z0 > 0) && (TAPER_Z1 > TAPER_Z0) && (TAPER_Z2 > TAPER_Z1))) begin : g_check_zones
    $error("amp_tokbuf_taper: zone bounds must ascend: 0 < TAPER_Z0 < TAPER_Z1 < TAPER_Z2");
  end
  if (((TAPER_Z1 - TAPER_Z0) > (1 << TAPER_SHIFT)) || ((TAPER_Z2 - TAPER_Z1) > (1 << TAPER_SHIFT)))
  begin : g_check_width
    $error("amp_tokbuf_taper: zones 1 and 2 must be at most 2^TAPER_SHIFT bytes wide");
  end

  logic        [STEP_W-1:0] step_q;  // steps done since load_i
  logic        [ LEN_W-1:0] len_q;
  logic        [ LEN_W-1:0] u_q;  // len - 1
  logic                     zero_q;  // len = 0: no token, no zone
  logic        [ LEN_W-1:0] v_q;  // u - TAPER_Z2
  taper_init_t              init_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= STEP_DONE;
    end else if (load_i) begin
      step_q <= '0;
    end else if (step_q != STEP_DONE) begin
      step_q <= step_q + STEP_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      len_q <= len_i;
    end
    if (step_q == STEP_W'(0)) begin
      u_q    <= len_q - LEN_W'(1);
      v_q    <= len_q - (Z2 + LEN_W'(1));
      zero_q <= (len_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_W'(1)) begin
      if (zero_q || (u_q < Z0)) begin
        init_q.has    <= 1'b0;
        init_q.zone   <= '0;
        init_q.offset <= '0;
      end else if (u_q < Z1) begin
        init_q.has    <= 1'b1;
        init_q.zone   <= TAPER_ZW'(1);
        init_q.offset <= TAPER_DW'(u_q - Z0) + TAPER_DW'(1);
      end else if (u_q < Z2) begin
        init_q.has    <= 1'b1;
        init_q.zone   <= TAPER_ZW'(2);
        init_q.offset <= TAPER_DW'(u_q - Z1) + TAPER_DW'(1);
      end else begin
        init_q.has    <= 1'b1;
        init_q.zone   <= TAPER_ZW'(3) + TAPER_ZW'(v_q >> TAPER_SHIFT);
        init_q.offset <= TAPER_DW'(v_q[TAPER_SHIFT-1:0]) + TAPER_DW'(1);
      end
    end
  end

  assign ready_o = (step_q == STEP_DONE) && !load_i;
  assign init_o  = init_q;
endmodule : amp_tokbuf_taper
