// amp_dbg_rdlat: AXI read latency per burst, from the AR handshake to the R handshake of the
// burst's last beat, in core cycles, sorted into the eight RD_LAT_BIN bins of the register map.
// The issue stamp (cycle bits 15:0) of each AXI ID is kept in a 64 x 16 RAM, written at the AR
// handshake and read at the last beat; an ID is reissued only after its last beat, so a read
// and a write of the same ID never meet in one cycle.
// Latency: bin_o pulses 3 cycles after the last beat's handshake (RAM read, difference, bin).
// Handshakes: none (observes the AR and R channels).
module amp_dbg_rdlat
  import amp_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [        15:0] cycle_i,
  // AXI read address and data channels (observed)
  input  logic                ar_valid_i,
  input  logic                ar_ready_i,
  input  logic [AXI_ID_W-1:0] ar_id_i,
  input  logic                r_valid_i,
  input  logic                r_ready_i,
  input  logic [AXI_ID_W-1:0] r_id_i,
  input  logic                r_last_i,
  // One-cycle pulse in the bin of a finished burst
  output logic [         7:0] bin_o
);
  localparam int unsigned N_IDS = 1 << AXI_ID_W;
  localparam int unsigned STAMP_W = 16;

  logic               ar_take;
  logic               r_end;
  logic               end_q;
  logic [STAMP_W-1:0] end_cycle_q;
  logic [STAMP_W-1:0] stamp;
  logic               diff_vld_q;
  logic [STAMP_W-1:0] diff_q;
  logic [        7:0] bin_d;
  logic [        7:0] bin_q;

  assign ar_take = ar_valid_i & ar_ready_i;
  assign r_end   = r_valid_i & r_ready_i & r_last_i;

  amp_ram_1r1w #(
    .DEPTH(N_IDS),
    .WIDTH(STAMP_W)
  ) u_stamp (
    .clk_i     (clk_i),
    .we_i      (ar_take),
    .waddr_i   (ar_id_i),
    .wdata_i   (cycle_i),
    .re_i      (r_end),
    .raddr_i   (r_id_i),
    .rdata_o   (stamp),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      end_q      <= 1'b0;
      diff_vld_q <= 1'b0;
      bin_q      <= '0;
    end else begin
      end_q      <= r_end;
      diff_vld_q <= end_q;
      bin_q      <= bin_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_end) begin
      end_cycle_q <= cycle_i;
    end
    if (end_q) begin
      diff_q <= end_cycle_q - stamp;
    end
  end

  // Bins: 0: < 64, 1: 64-127, 2: 128-191, 3: 192-255, 4: 256-383, 5: 384-511, 6: 512-1023,
  // 7: 1024 or more.
  always_comb begin
    bin_d = '0;
    if (diff_vld_q) begin
      if (diff_q >= 16'd1024) begin
        bin_d[7] = 1'b1;
      end else if (diff_q >= 16'd512) begin
        bin_d[6] = 1'b1;
      end else if (diff_q >= 16'd384) begin
        bin_d[5] = 1'b1;
      end else if (diff_q >= 16'd256) begin
        bin_d[4] = 1'b1;
      end else if (diff_q >= 16'd192) begin
        bin_d[3] = 1'b1;
      end else if (diff_q >= 16'd128) begin
        bin_d[2] = 1'b1;
      end else if (diff_q >= 16'd64) begin
        bin_d[1] = 1'b1;
      end else begin
        bin_d[0] = 1'b1;
      end
    end
  end

  assign bin_o = bin_q;
endmodule : amp_dbg_rdlat
