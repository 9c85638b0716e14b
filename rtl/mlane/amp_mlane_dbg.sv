// amp_mlane_dbg: debug read ports of the match-search lane (register map targets HASH and
// CHIST, contract amp_dbgrd_if). Each port takes one request while none is in flight. A request
// taken while the lane has no segment (idle_i) and with its index in range reads the RAM in the
// cycle it is taken (hash table: one copy of one bank through amp_mlane_htab; history: one row of
// the four banks through amp_mlane_hist); the next cycle registers the selected fields as the
// response. Any other request gets rsp_err with data 0 and reads nothing.
// Latency: rsp_valid two cycles after req_valid && req_ready, one pulse per request.
module amp_mlane_dbg
  import amp_pkg::*;
#(
  parameter  int unsigned W       = 8,
  parameter  int unsigned H       = 4096,
  parameter  int unsigned WIN     = 32768,
  localparam int unsigned HASH_W  = $clog2(H),
  localparam int unsigned POS_W   = $clog2(WIN) + 2,
  localparam int unsigned KMAX    = 32,
  localparam int unsigned HWORDS  = WIN / W + KMAX,
  localparam int unsigned HWI_W   = $clog2(HWORDS),
  localparam int unsigned HROWS   = HWORDS / 4,
  localparam int unsigned ROW_W   = $clog2(HROWS),
  localparam int unsigned NW      = 8 / W,            // history words per 8 bytes
  localparam int unsigned CH_ENTS = HWORDS / NW       // CHIST indices
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   idle_i,         // the lane has no segment
  // Debug read ports (debug and performance unit)
         amp_dbgrd_if.unit                       dbg_hash,
         amp_dbgrd_if.unit                       dbg_chist,
  // Hash table debug read (amp_mlane_htab), fields the cycle after ht_req_o
  output logic                                   ht_req_o,
  output logic             [HASH_W-1:0]          ht_hash_o,
  input  logic                                   ht_live_i,
  input  logic                                   ht_s1_valid_i,
  input  logic             [ POS_W-1:0]          ht_s1_pos_i,
  input  logic             [ POS_W-1:0]          ht_s0_pos_i,
  // History debug read (amp_mlane_hist), bank words the cycle after hr_req_o
  output logic                                   hr_req_o,
  output logic             [ ROW_W-1:0]          hr_row_o,
  input  logic             [       3:0][W*8-1:0] hr_rdata_i
);
  // Parameter checks at elaboration
  if ((W != 4) && (W != 8)) begin : g_param_check0
    $error("amp_mlane_dbg: W must be 4 or 8");
  end
  if (DBG_DATA_W != 64) begin : g_param_check1
    $error("amp_mlane_dbg: the debug data word must be 64 bits");
  end
  if ((H > (1 << DBG_ADDR_W)) || (CH_ENTS > (1 << DBG_ADDR_W))) begin : g_param_check2
    $error("amp_mlane_dbg: debug index too narrow");
  end

  // ---------------------------------------------------------------------------------------------
  // Hash table port
  // ---------------------------------------------------------------------------------------------
  logic                  ht_take;
  logic                  ht_ok;
  logic                  ht_s1_q;  // request taken last cycle
  logic                  ht_s1_ok_q;  // ... and served: RAM data this cycle
  logic                  ht_rsp_q;
  logic                  ht_err_q;
  logic [DBG_DATA_W-1:0] ht_data_q;

  assign dbg_hash.req_ready = ~ht_s1_q;
  assign ht_take            = dbg_hash.req_valid & ~ht_s1_q;
  assign ht_ok              = idle_i & (dbg_hash.req_addr < DBG_ADDR_W'(H));
  assign ht_req_o           = ht_take & ht_ok;
  assign ht_hash_o          = HASH_W'(dbg_hash.req_addr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ht_s1_q  <= 1'b0;
      ht_rsp_q <= 1'b0;
    end else begin
      ht_s1_q  <= ht_take;
      ht_rsp_q <= ht_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ht_take) begin
      ht_s1_ok_q <= ht_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ht_s1_q) begin
      ht_err_q <= ~ht_s1_ok_q;
      if (ht_s1_ok_q) begin
        ht_data_q <= {ht_live_i, ht_s1_valid_i, 30'(ht_s1_pos_i), 32'(ht_s0_pos_i)};
      end else begin
        ht_data_q <= '0;
      end
    end
  end

  assign dbg_hash.rsp_valid = ht_rsp_q;
  assign dbg_hash.rsp_err   = ht_err_q;
  assign dbg_hash.rsp_data  = ht_data_q;

  // ---------------------------------------------------------------------------------------------
  // History port: index i is history word NW*i, in bank (NW*i) mod 4 and row (NW*i) div 4; for
  // W = 4 the second word is in the next bank of the same row.
  // ---------------------------------------------------------------------------------------------
  logic                  hr_take;
  logic                  hr_ok;
  logic [     HWI_W-1:0] hr_word;
  logic                  hr_s1_q;
  logic                  hr_s1_ok_q;
  logic [           1:0] hr_bank_q;
  logic                  hr_rsp_q;
  logic                  hr_err_q;
  logic [DBG_DATA_W-1:0] hr_data_q;
  logic [DBG_DATA_W-1:0] hr_sel;

  assign dbg_chist.req_ready = ~hr_s1_q;
  assign hr_take             = dbg_chist.req_valid & ~hr_s1_q;
  assign hr_ok               = idle_i & (dbg_chist.req_addr < DBG_ADDR_W'(CH_ENTS));
  assign hr_word             = HWI_W'(dbg_chist.req_addr << $clog2(NW));
  assign hr_req_o            = hr_take & hr_ok;
  assign hr_row_o            = ROW_W'(hr_word >> 2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hr_s1_q  <= 1'b0;
      hr_rsp_q <= 1'b0;
    end else begin
      hr_s1_q  <= hr_take;
      hr_rsp_q <= hr_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hr_take) begin
      hr_s1_ok_q <= hr_ok;
      hr_bank_q  <= hr_word[1:0];
    end
  end

  always_comb begin
    hr_sel = '0;
    for (int unsigned k = 0; k < NW; k++) begin
      hr_sel[k*W*8+:W*8] = hr_rdata_i[2'(hr_bank_q+2'(k))];
    end
  end

  always_ff @(posedge clk_i) begin
    if (hr_s1_q) begin
      hr_err_q <= ~hr_s1_ok_q;
      if (hr_s1_ok_q) begin
        hr_data_q <= hr_sel;
      end else begin
        hr_data_q <= '0;
      end
    end
  end

  assign dbg_chist.rsp_valid = hr_rsp_q;
  assign dbg_chist.rsp_err   = hr_err_q;
  assign dbg_chist.rsp_data  = hr_data_q;
endmodule : amp_mlane_dbg
