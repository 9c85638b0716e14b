// amp_ram_1p: single-port synchronous RAM wrapper (one read or write per cycle).
// Read data appears on rdata_o the cycle after req_i with we_i low and holds until the next read.
// Debug read port: while dbg_req_i is high the port serves dbg_addr_i (read only) and ignores
// the user request; users must be halted then. Debug data returns on rdata_o one cycle later.
// Behavioral model for simulation. With AMP_ASAP7_MACROS defined (syn/ flow only), arrays over
// 4,096 bits are built from the ASAP7 fake single-port SRAM macros instead.
module amp_ram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  // User port
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o,
  // Debug read port
  input  logic              dbg_req_i,
  input  logic [ADDR_W-1:0] dbg_addr_i
);
  // Parameter checks at elaboration
  if (DEPTH < 2) begin : g_param_check0
    $error("amp_ram_1p: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : g_param_check1
    $error("amp_ram_1p: WIDTH must be at least 1");
  end

  logic              rd_en;
  logic              wr_en;
  logic [ADDR_W-1:0] rd_addr;

  assign rd_en   = dbg_req_i | (req_i & ~we_i);
  assign wr_en   = req_i & we_i & ~dbg_req_i;
  assign rd_addr = dbg_req_i ? dbg_addr_i : addr_i;

`ifdef AMP_ASAP7_MACROS
  // Synthesis on ASAP7: arrays over MACRO_MIN_BITS are tiled from one single-port fake SRAM
  // macro type, the one that wastes the fewest bits for DEPTH x WIDTH (ties: the larger macro).
  // Tiles in one row share the address; a row is selected by the high address bits, and the
  // row of the last read is registered to select the read data. The macro output is taken to
  // hold between accesses, as the wrapper's contract requires.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned N_MACROS = 7;
  localparam int unsigned MACRO_DEPTH[N_MACROS] = '{2048, 256, 256, 256, 256, 128, 512};
  localparam int unsigned MACRO_WIDTH[N_MACROS] = '{39, 256, 128, 64, 34, 64, 8};

  function automatic int unsigned macro_bits(int unsigned m);
    return ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) * MACRO_DEPTH[m] *
        ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]) * MACRO_WIDTH[m];
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned m = 1; m < N_MACROS; m++) begin
      if (macro_bits(m) < macro_bits(best)) begin
        best = m;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en) begin
        mem_q[addr_i] <= wdata_i;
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
    localparam int unsigned MSEL = best_macro();
    localparam int unsigned MD = MACRO_DEPTH[MSEL];
    localparam int unsigned MW = MACRO_WIDTH[MSEL];
    localparam int unsigned MA_W = $clog2(MD);
    localparam int unsigned N_ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned N_COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROW_W = (N_ROWS > 1) ? $clog2(N_ROWS) : 1;
    localparam int unsigned XA_W = MA_W + ROW_W;

    logic [     XA_W-1:0] addr_x;
    logic [     MA_W-1:0] macro_addr;
    logic [    ROW_W-1:0] row;
    logic [    ROW_W-1:0] rd_row_q;
    logic [N_COLS*MW-1:0] wdata_x;
    logic [N_COLS*MW-1:0] rdata_row  [N_ROWS];

    assign addr_x     = XA_W'(wr_en ? addr_i : rd_addr);
    assign macro_addr = addr_x[MA_W-1:0];
    assign row        = (N_ROWS > 1) ? ROW_W'(addr_x >> MA_W) : '0;
    assign wdata_x    = (N_COLS * MW)'(wdata_i);

    // Read row register: selects the row whose macro output holds the last read.
    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rd_row_q <= row;
      end
    end

    assign rdata_o = rdata_row[rd_row_q][WIDTH-1:0];

    for (genvar r = 0; r < N_ROWS; r++) begin : g_row
      logic ce;
      assign ce = (rd_en | wr_en) & (row == ROW_W'(r));
      for (genvar c = 0; c < N_COLS; c++) begin : g_col
        if (MSEL == 0) begin : g_m2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else if (MSEL == 1) begin : g_m256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else if (MSEL == 2) begin : g_m256x128
          fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else if (MSEL == 3) begin : g_m256x64
          fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else if (MSEL == 4) begin : g_m256x34
          fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else if (MSEL == 5) begin : g_m128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end else begin : g_m512x8
          fakeram_512x8 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (wr_en),
            .addr_in(macro_addr),
            .wd_in  (wdata_x[c*MW+:MW]),
            .rd_out (rdata_row[r][c*MW+:MW])
          );
        end
      end
    end
  end
`endif
endmodule : amp_ram_1p
