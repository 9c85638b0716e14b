// amp_ram_1r1w: synchronous RAM wrapper with one read and one write port on one clock.
// Read data appears on rdata_o the cycle after re_i and holds until the next read. A read of the
// address written in the same cycle returns the old data.
// Debug read port: while dbg_req_i is high the read port serves dbg_addr_i and ignores re_i;
// readers must be halted then. Debug data returns on rdata_o one cycle later.
// Behavioral model for simulation; synthesis maps it to the ASAP7 register-file macros (syn/).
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

  logic [ WIDTH-1:0] mem_q   [DEPTH];
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  assign rd_en   = dbg_req_i | re_i;
  assign rd_addr = dbg_req_i ? dbg_addr_i : raddr_i;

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
endmodule : amp_ram_1r1w
