// amp_ram_1p: single-port synchronous RAM wrapper (one read or write per cycle).
// Read data appears on rdata_o the cycle after req_i with we_i low and holds until the next read.
// Debug read port: while dbg_req_i is high the port serves dbg_addr_i (read only) and ignores
// the user request; users must be halted then. Debug data returns on rdata_o one cycle later.
// Behavioral model for simulation; synthesis maps it to the ASAP7 memory macros (syn/).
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

  logic [ WIDTH-1:0] mem_q   [DEPTH];
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  assign rd_en   = dbg_req_i | (req_i & ~we_i);
  assign rd_addr = dbg_req_i ? dbg_addr_i : addr_i;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i && !dbg_req_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en) begin
      rdata_o <= mem_q[rd_addr];
    end
  end
endmodule : amp_ram_1p
