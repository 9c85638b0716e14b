// amp_rdma_rot: byte rotator of the read DMA return path, shared by all ports.
// Output byte j is input byte (j + rot) mod DATA_BYTES, so that the byte at the item's offset
// lands at the port's fill position. Two register stages: the first rotates by rot[1:0]
// bytes, the second by the rest (multiples of four bytes), which keeps each stage at two or
// three mux levels on the DATA_BYTES * 8 wide path. Latency two cycles, no stall: one item in
// and one out per cycle; the item and port travel with the data.
module amp_rdma_rot
  import amp_rdma_pkg::*;
#(
  parameter  int unsigned NUM_PORTS  = 4,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned PORT_W     = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned OFF_W      = $clog2(DATA_BYTES)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // Items from the reorder buffer
  input  logic                        in_valid_i,
  input  logic     [      PORT_W-1:0] in_port_i,
  input  rd_item_e                    in_kind_i,
  input  logic     [       OFF_W-1:0] in_rot_i,
  input  logic     [    RD_OFF_W-1:0] in_fill_i,
  input  logic     [    RD_TOT_W-1:0] in_total_i,
  input  logic                        in_cmd_last_i,
  input  logic     [             1:0] in_resp_i,
  input  logic     [DATA_BYTES*8-1:0] in_data_i,
  // Rotated items
  output logic                        out_valid_o,
  output logic     [      PORT_W-1:0] out_port_o,
  output rd_item_e                    out_kind_o,
  output logic     [    RD_OFF_W-1:0] out_fill_o,
  output logic     [    RD_TOT_W-1:0] out_total_o,
  output logic                        out_cmd_last_o,
  output logic     [             1:0] out_resp_o,
  output logic     [DATA_BYTES*8-1:0] out_data_o
);
  localparam int unsigned W = DATA_BYTES * 8;

  // Item fields the merge stage needs
  typedef struct packed {
    rd_item_e            kind;
    logic [RD_OFF_W-1:0] fill;
    logic [RD_TOT_W-1:0] total;
    logic                cmd_last;
    logic [1:0]          resp;
  } merge_item_t;

  logic                     a_valid_q;
  logic        [PORT_W-1:0] a_port_q;
  merge_item_t              a_item_q;
  logic        [ OFF_W-1:0] a_rot_hi_q;
  logic        [     W-1:0] a_data_q;
  logic        [     W-1:0] a_rot;
  logic        [     W-1:0] b_rot;
  logic                     b_valid_q;
  logic        [PORT_W-1:0] b_port_q;
  merge_item_t              b_item_q;
  logic        [     W-1:0] b_data_q;
  logic        [ OFF_W-1:0] rot_lo;
  merge_item_t              in_item;

  assign rot_lo = OFF_W'(in_rot_i[1:0]);
  assign in_item = '{
          kind: in_kind_i,
          fill: in_fill_i,
          total: in_total_i,
          cmd_last: in_cmd_last_i,
          resp: in_resp_i
      };

  // Byte j takes byte (j + rot) mod DATA_BYTES (DATA_BYTES is a power of two: index wraps).
  always_comb begin
    for (int unsigned j = 0; j < DATA_BYTES; j++) begin
      a_rot[8*j+:8] = in_data_i[8*(OFF_W'(j)+rot_lo)+:8];
      b_rot[8*j+:8] = a_data_q[8*(OFF_W'(j)+a_rot_hi_q)+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid_i;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      a_port_q   <= in_port_i;
      a_item_q   <= in_item;
      a_rot_hi_q <= in_rot_i & ~OFF_W'(3);
      a_data_q   <= a_rot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_port_q <= a_port_q;
      b_item_q <= a_item_q;
      b_data_q <= b_rot;
    end
  end

  assign out_valid_o    = b_valid_q;
  assign out_port_o     = b_port_q;
  assign out_kind_o     = b_item_q.kind;
  assign out_fill_o     = b_item_q.fill;
  assign out_total_o    = b_item_q.total;
  assign out_cmd_last_o = b_item_q.cmd_last;
  assign out_resp_o     = b_item_q.resp;
  assign out_data_o     = b_data_q;
endmodule : amp_rdma_rot
