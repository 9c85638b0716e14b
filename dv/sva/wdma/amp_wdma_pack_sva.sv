// amp_wdma_pack_sva: checker of one writer port's packer, bound into every amp_wdma_pack.
// Writer side: open and data payloads stable while valid and not ready, dat_nbytes at most
// DATA_BYTES, data only inside an open stream. DMA side: no byte written to the burst buffer
// outside [open_addr, open_addr + open_cap) of its stream (the window is carried along the
// three pipeline stages), dat_full exactly when the open stream has no capacity left, no open
// while a stream is open. Cover points: overflow, the extra close cycle, a full-width beat at a
// non-zero offset, an empty stream.
module amp_wdma_pack_sva
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned OFS_W      = $clog2(DATA_BYTES),
  localparam int unsigned WADDR_W    = AXI_ADDR_W - OFS_W
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    open_valid_i,
  input logic                    open_ready_o,
  input logic [  AXI_ADDR_W-1:0] open_addr_i,
  input logic [       LEN_W-1:0] open_cap_i,
  input logic                    dat_valid_i,
  input logic                    dat_ready_o,
  input logic [DATA_BYTES*8-1:0] dat_data_i,
  input logic [       CNT_W-1:0] dat_nbytes_i,
  input logic                    dat_last_i,
  input logic                    dat_full_o,
  input logic                    open_q,
  input logic                    flush_q,
  input logic [       LEN_W-1:0] rem_q,
  input logic                    op_valid,
  input logic                    op_emit,
  input logic                    drop,
  input logic [     WADDR_W-1:0] waddr_q,
  input logic                    wr_valid_o,
  input logic [  DATA_BYTES-1:0] wr_strb_o,
  input logic [       OFS_W-1:0] ofs_q
);
  localparam int unsigned WIN_W = AXI_ADDR_W + 1;

  logic open_fire;
  logic beat_fire;
  assign open_fire = open_valid_i & open_ready_o;
  assign beat_fire = dat_valid_i & dat_ready_o;

  // Writer handshakes.
  a_open_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_i && !open_ready_o |=> open_valid_i && $stable(
      open_addr_i
  ) && $stable(
      open_cap_i
  ));
  a_dat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid_i && !dat_ready_o |=> dat_valid_i && $stable(
      dat_nbytes_i
  ) && $stable(
      dat_last_i
  ) && $stable(
      dat_data_i
  ));
  a_nbytes_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid_i |-> 32'(dat_nbytes_i) <= DATA_BYTES);
  a_ready_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_ready_o |-> open_q && !flush_q);
  a_open_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_ready_o |-> !open_q && !flush_q);
  a_full_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_full_o == (open_q && rem_q == '0));

  // Capacity window of the open stream, carried to stage 4 with each emitted word.
  logic [WIN_W-1:0] win_lo_q;
  logic [WIN_W-1:0] win_hi_q;
  logic             d_valid_q[3];
  logic [WIN_W-1:0] d_lo_q   [3];
  logic [WIN_W-1:0] d_hi_q   [3];
  logic [WIN_W-1:0] d_base_q [3];

  always_ff @(posedge clk_i) begin
    if (open_fire) begin
      win_lo_q <= WIN_W'(open_addr_i);
      win_hi_q <= WIN_W'(open_addr_i) + WIN_W'(open_cap_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < 3; i++) begin
        d_valid_q[i] <= 1'b0;
      end
    end else begin
      d_valid_q[0] <= op_valid & op_emit;
      d_lo_q[0] <= win_lo_q;
      d_hi_q[0] <= win_hi_q;
      d_base_q[0] <= WIN_W'({waddr_q, OFS_W'(0)});
      for (int i = 1; i < 3; i++) begin
        d_valid_q[i] <= d_valid_q[i-1];
        d_lo_q[i] <= d_lo_q[i-1];
        d_hi_q[i] <= d_hi_q[i-1];
        d_base_q[i] <= d_base_q[i-1];
      end
    end
  end

  logic in_window;
  always_comb begin
    in_window = 1'b1;
    for (int j = 0; j < DATA_BYTES; j++) begin
      if (wr_strb_o[j] && (d_base_q[2] + WIN_W'(j) < d_lo_q[2]
                           || d_base_q[2] + WIN_W'(j) >= d_hi_q[2])) begin
        in_window = 1'b0;
      end
    end
  end

  a_write_aligned_to_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o == d_valid_q[2]);
  a_write_in_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> in_window);
  a_write_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_strb_o != '0);

  // Cover points.
  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);
  c_close_extra_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_q && op_valid);
  c_full_beat_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_fire && 32'(dat_nbytes_i) == DATA_BYTES && ofs_q != '0);
  c_empty_stream :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    open_fire ##1 (beat_fire && dat_last_i && dat_nbytes_i == '0));
endmodule : amp_wdma_pack_sva
