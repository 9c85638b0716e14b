// amp_mlane_hist: history RAM of the match-search lane.
// Four banks of amp_ram_1r1w, HROWS x W bytes each; word a (one window of W bytes) lives in
// bank a mod 4, row a div 4. Write port: one word per cycle at a word index (0 .. HWORDS-1),
// or a word pair at an even index (a, a+1: two banks, the same row) while priming.
// Read port: the four words a .. a+3 for a first word a = 4*row0 + abank: bank k reads row0
// when k >= abank, else row1 (= row0 + 1, wrapped); the reader picks 2W bytes at any byte
// offset from words a, a+1, a+2. Read data on rdata_o the cycle after re_i, held until the
// next read. A read never needs the word written in the same cycle (the reader reads only
// words written at least one cycle before). Debug read (lane idle only): dbg_req_i reads row
// dbg_row_i of all four banks through the wrappers' debug inputs, data on rdata_o as for re_i.
module amp_mlane_hist #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HWI_W  = $clog2(HWORDS),
  localparam int unsigned HROWS  = HWORDS / 4,
  localparam int unsigned ROW_W  = $clog2(HROWS)
) (
  input  logic                      clk_i,
  // Write port (from the assembler)
  input  logic                      we_i,
  input  logic                      pair_i,     // two words: widx_i (even) and widx_i + 1
  input  logic [HWI_W-1:0]          widx_i,
  input  logic [2*W*8-1:0]          wdata_i,    // word widx_i in the low half
  // Read port (from the selector)
  input  logic                      re_i,
  input  logic [      1:0]          abank_i,
  input  logic [ROW_W-1:0]          row0_i,
  input  logic [ROW_W-1:0]          row1_i,
  output logic [      3:0][W*8-1:0] rdata_o,    // word of each bank
  // Debug read, only while the lane has no segment
  input  logic                      dbg_req_i,
  input  logic [ROW_W-1:0]          dbg_row_i
);
  logic [3:0] below;  // banks below abank hold words a+1 .. a+3 of the next row

  assign below = (4'b0001 << abank_i) - 4'b0001;

  for (genvar k = 0; k < 4; k++) begin : g_bank
    logic             bank_we;
    logic             bank_hi;  // this bank takes the second word of a pair
    logic [  W*8-1:0] bank_wdata;
    logic [ROW_W-1:0] bank_raddr;

    assign bank_hi    = pair_i & (2'(widx_i[1:0] + 2'd1) == 2'(k));
    assign bank_we    = we_i & ((widx_i[1:0] == 2'(k)) | bank_hi);
    assign bank_wdata = bank_hi ? wdata_i[W*8+:W*8] : wdata_i[0+:W*8];
    assign bank_raddr = below[k] ? row1_i : row0_i;

    amp_ram_1r1w #(
      .DEPTH(HROWS),
      .WIDTH(W * 8)
    ) u_ram (
      .clk_i     (clk_i),
      .we_i      (bank_we),
      .waddr_i   (ROW_W'(widx_i >> 2)),
      .wdata_i   (bank_wdata),
      .re_i      (re_i),
      .raddr_i   (bank_raddr),
      .rdata_o   (rdata_o[k]),
      .dbg_req_i (dbg_req_i),
      .dbg_addr_i(dbg_row_i)
    );
  end
endmodule : amp_mlane_hist
