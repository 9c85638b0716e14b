// amp_ram_1r1w: synchronous RAM wrapper with one read and one write port on one clock.
// Read data appears on rdata_o the cycle after re_i and holds until the next read. A read of the
// address written in the same cycle returns the old data.
// Debug read port: while dbg_req_i is high the read port serves dbg_addr_i and ignores re_i;
// readers must be halted then. Debug data returns on rdata_o one cycle later.
// Behavioral model for simulation. With AMP_ASAP7_MACROS defined (syn/ flow only), arrays over
// 4,096 bits are built from the ASAP7 fake register-file macros instead.
module amp_ram_1r1w #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  // Write port
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  // Read port
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o,
  // Debug read port
  input  logic              dbg_req_i,
  input  logic [ADDR_W-1:0] dbg_addr_i
);
  // Parameter checks at elaboration
  if (DEPTH < 2) begin : g_param_check0
    $error("amp_ram_1r1w: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : g_param_check1
    $error("amp_ram_1r1w: WIDTH must be at least 1");
  end

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  assign rd_en   = dbg_req_i | re_i;
  assign rd_addr = dbg_req_i ? dbg_addr_i : raddr_i;

`ifdef AMP_ASAP7_MACROS
  // Synthesis on ASAP7: arrays over MACRO_MIN_BITS are tiled from the 128 x 64 fake register
  // file macro (one read port, one write port, same clock). Tiles in one row share the
  // addresses; the write row and the read row come from the high address bits, and the row of
  // the last read is registered to select the read data. A read of the address written in the
  // same cycle returns the old data, as in the model; the macro output is taken to hold
  // between reads.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rdata_o <= mem_q[rd_addr];
      end
    end
  end

`ifdef AMP_ASAP7_MACROS
  if (USE_MACRO) begin : g_macro
    localparam int unsigned MD = 128;
    localparam int unsigned MW = 64;
    localparam int unsigned MA_W = $clog2(MD);
    localparam int unsigned N_ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned N_COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROW_W = (N_ROWS > 1) ? $clog2(N_ROWS) : 1;
    localparam int unsigned XA_W = MA_W + ROW_W;

    logic [     XA_W-1:0] raddr_x;
    logic [     XA_W-1:0] waddr_x;
    logic [    ROW_W-1:0] rd_row;
    logic [    ROW_W-1:0] wr_row;
    logic [    ROW_W-1:0] rd_row_q;
    logic [N_COLS*MW-1:0] wdata_x;
    logic [N_COLS*MW-1:0] rdata_row[N_ROWS];

    assign raddr_x = XA_W'(rd_addr);
    assign waddr_x = XA_W'(waddr_i);
    assign rd_row  = (N_ROWS > 1) ? ROW_W'(raddr_x >> MA_W) : '0;
    assign wr_row  = (N_ROWS > 1) ? ROW_W'(waddr_x >> MA_W) : '0;
    assign wdata_x = (N_COLS * MW)'(wdata_i);

    // Read row register: selects the row whose macro output holds the last read.
    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rdata_o = rdata_row[rd_row_q][WIDTH-1:0];

    for (genvar r = 0; r < N_ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = rd_en & (rd_row == ROW_W'(r));
      assign row_we = we_i & (wr_row == ROW_W'(r));
      for (genvar c = 0; c < N_COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (row_re),
          .raddr_in (raddr_x[MA_W-1:0]),
          .rdata_out(rdata_row[r][c*MW+:MW]),
          .wclk     (clk_i),
          .wen_in   (row_we),
          .waddr_in (waddr_x[MA_W-1:0]),
          .wdata_in (wdata_x[c*MW+:MW]),
          .wmask_in ({MW{1'b1}})
        );
      end
    end
  end
`endif
endmodule : amp_ram_1r1w
