// amp_seg_hold: holding FIFO of an output placement channel, DEPTH words in GROUPS RAM groups
// (amp_ram_1r1w of DEPTH / GROUPS words each) with the head in the RAM output register, as
// amp_rdma_fifo: capacity DEPTH + 1 words; push with push_valid_i while push_ready_o
// (registered: room in the RAM); a word reaches the head two cycles after its push; pop with
// pop_i while head_valid_o, the next word is read in the same cycle (one pop per cycle).
// Words are written and read in group order, each group from its address 0 up. Every group has
// its own registered write and read address, advanced only by that group's accesses, so each
// address register drives the macros of one group only (one register for the whole buffer would
// drive every macro's address pins) and no two of them are equal by construction. The current
// write and read groups are registers too; the head comes from the group of the last read.
// count_o: words held, head included. No flush.
module amp_seg_hold #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 256,
  parameter  int unsigned GROUPS  = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // Push side
  input  logic               push_valid_i,
  output logic               push_ready_o,
  input  logic [  WIDTH-1:0] push_data_i,
  // Head
  output logic               head_valid_o,
  output logic [  WIDTH-1:0] head_data_o,
  input  logic               pop_i,
  // Fill level
  output logic [COUNT_W-1:0] count_o
);
  localparam int unsigned GDEPTH = DEPTH / GROUPS;
  localparam int unsigned GA_W = (GDEPTH > 1) ? $clog2(GDEPTH) : 1;
  localparam int unsigned G_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (GROUPS < 1 || (GROUPS & (GROUPS - 1)) != 0 || GDEPTH < 2 || GDEPTH * GROUPS != DEPTH)
  begin : g_bad_groups
    $error("amp_seg_hold: GROUPS must be a power of two dividing DEPTH into groups of 2 or more");
  end

  logic [    G_W-1:0]            wr_grp_q;
  logic [    G_W-1:0]            rd_grp_q;
  logic [    G_W-1:0]            head_grp_q;  // group of the last read
  logic [ GROUPS-1:0][ GA_W-1:0] waddr_q;
  logic [ GROUPS-1:0][ GA_W-1:0] raddr_q;
  logic [COUNT_W-1:0]            ram_cnt_q;  // words in the RAM, not yet read
  logic                          head_valid_q;
  logic                          push;
  logic                          ram_re;
  logic [ GROUPS-1:0][WIDTH-1:0] rdata;

  assign push_ready_o = (ram_cnt_q < COUNT_W'(DEPTH));
  assign push = push_valid_i & push_ready_o;
  // Words counted in ram_cnt_q were written in an earlier cycle and are safe to read.
  assign ram_re = (ram_cnt_q != '0) & (~head_valid_q | pop_i);
  assign head_valid_o = head_valid_q;
  assign head_data_o = rdata[head_grp_q];
  assign count_o = ram_cnt_q + COUNT_W'(head_valid_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_grp_q     <= '0;
      rd_grp_q     <= '0;
      head_grp_q   <= '0;
      waddr_q      <= '0;
      raddr_q      <= '0;
      ram_cnt_q    <= '0;
      head_valid_q <= 1'b0;
    end else begin
      // A group's address wraps at its end; the group pointer then moves to the next group.
      if (push) begin
        waddr_q[wr_grp_q] <= waddr_q[wr_grp_q] + 1'b1;
        if (waddr_q[wr_grp_q] == GA_W'(GDEPTH - 1)) begin
          wr_grp_q <= (GROUPS > 1) ? wr_grp_q + 1'b1 : '0;
        end
      end
      if (ram_re) begin
        raddr_q[rd_grp_q] <= raddr_q[rd_grp_q] + 1'b1;
        head_grp_q        <= rd_grp_q;
        if (raddr_q[rd_grp_q] == GA_W'(GDEPTH - 1)) begin
          rd_grp_q <= (GROUPS > 1) ? rd_grp_q + 1'b1 : '0;
        end
      end
      ram_cnt_q <= ram_cnt_q + COUNT_W'(push) - COUNT_W'(ram_re);
      if (ram_re) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_grp
    amp_ram_1r1w #(
      .DEPTH(GDEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk_i     (clk_i),
      .we_i      (push && wr_grp_q == G_W'(g)),
      .waddr_i   (waddr_q[g]),
      .wdata_i   (push_data_i),
      .re_i      (ram_re && rd_grp_q == G_W'(g)),
      .raddr_i   (raddr_q[g]),
      .rdata_o   (rdata[g]),
      .dbg_req_i (1'b0),
      .dbg_addr_i('0)
    );
  end
endmodule : amp_seg_hold
