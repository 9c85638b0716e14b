// amp_nl_ram_tb: check of the RAM macro simulation models of dv/netlist against the behavioural
// RAM wrappers. Built twice by run_ram_check.sh: once with AMP_ASAP7_MACROS, so that the
// wrappers amp_ram_1p and amp_ram_1r1w tile the macro models (one size per macro type of the
// wrappers' mapping rule, and tiled sizes of several rows and columns), once without it (the
// wrappers' behavioural arrays, the reference). Both builds get the same stimulus from one
// xorshift generator per instance: every address written once, then random reads, writes and
// debug reads. Each cycle after an instance's first read of the random phase its read data
// goes to the output file; the script compares the two files, sorted (the order of the
// instances' processes within a cycle is the simulator's).
// Latency: none of its own; the wrappers' one-cycle read.
module amp_nl_ram_tb;
  // The stimulus processes update the generator state several times a cycle.
  /* verilator lint_off BLKSEQ */
  localparam int unsigned N_1P = 9;
  localparam int unsigned N_2P = 3;
  // Sizes: 256x34, 2048x39, 256x256, 256x128, 256x64, 128x64, 512x8 (one macro each), 1032x64
  // (nine rows of 128x64), 572x19 (two rows, three columns of 512x8)
  localparam int unsigned DEPTH_1P[N_1P] = '{256, 2048, 256, 256, 256, 128, 512, 1032, 572};
  localparam int unsigned WIDTH_1P[N_1P] = '{34, 39, 256, 128, 64, 64, 8, 64, 19};
  // Register-file sizes: 128x64 (one macro), 1024x128 (eight rows, two columns), 60x100
  localparam int unsigned DEPTH_2P[N_2P] = '{128, 1024, 60};
  localparam int unsigned WIDTH_2P[N_2P] = '{64, 128, 100};
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned INIT_CYCLES = 2048;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int fd;

  always #5 clk = ~clk;

  initial begin
    string path;
    if (!$value$plusargs("out=%s", path)) begin
      $fatal(1, "amp_nl_ram_tb: +out=<file> missing");
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $fatal(1, "amp_nl_ram_tb: cannot open %s", path);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == INIT_CYCLES + RANDOM_CYCLES) begin
      $fclose(fd);
      $finish;
    end
  end

  // Next state of a 64-bit xorshift generator.
  function automatic logic [63:0] xorshift(logic [63:0] s);
    s = s ^ (s << 13);
    s = s ^ (s >> 7);
    s = s ^ (s << 17);
    return s;
  endfunction

  // A value below n from 16 random bits.
  function automatic int unsigned below(logic [15:0] r, int unsigned n);
    return int'((64'(r) * 64'(n)) >> 16);
  endfunction

  for (genvar i = 0; i < N_1P; i++) begin : g_1p
    localparam int unsigned D = DEPTH_1P[i];
    localparam int unsigned W = WIDTH_1P[i];
    localparam int unsigned AW = $clog2(D);
    logic [  63:0] rnd = 64'h9e37_79b9_7f4a_7c15 + 64'(i);
    logic          req;
    logic          we;
    logic [AW-1:0] addr;
    logic [ W-1:0] wdata;
    logic [ W-1:0] rdata;
    logic          dbg_req;
    logic [AW-1:0] dbg_addr;
    logic          seen_read = 1'b0;
    logic [ 255:0] wide;

    always @(negedge clk) begin
      rnd = xorshift(rnd);
      if (cycle < D) begin
        req      = 1'b1;
        we       = 1'b1;
        addr     = AW'(cycle);
        dbg_req  = 1'b0;
        dbg_addr = '0;
      end else begin
        req      = rnd[0] | rnd[1];
        we       = rnd[2] & rnd[3];
        addr     = AW'(below(rnd[31:16], D));
        dbg_req  = (rnd[7:4] == 4'd0) && (cycle >= INIT_CYCLES);
        dbg_addr = AW'(below(rnd[47:32], D));
      end
      for (int unsigned b = 0; b < 256; b += 64) begin
        rnd = xorshift(rnd);
        wide[b+:64] = rnd;
      end
      wdata = W'(wide);
      if (cycle >= INIT_CYCLES && seen_read) begin
        $fdisplay(fd, "%0d 1p%0d %h", cycle, i, rdata);
      end
      if (cycle >= INIT_CYCLES && (dbg_req || (req && !we))) begin
        seen_read = 1'b1;
      end
    end

    amp_ram_1p #(
      .DEPTH(D),
      .WIDTH(W)
    ) u_ram (
      .clk_i     (clk),
      .req_i     (req),
      .we_i      (we),
      .addr_i    (addr),
      .wdata_i   (wdata),
      .rdata_o   (rdata),
      .dbg_req_i (dbg_req),
      .dbg_addr_i(dbg_addr)
    );
  end

  for (genvar i = 0; i < N_2P; i++) begin : g_2p
    localparam int unsigned D = DEPTH_2P[i];
    localparam int unsigned W = WIDTH_2P[i];
    localparam int unsigned AW = $clog2(D);
    logic [  63:0] rnd = 64'h2545_f491_4f6c_dd1d + 64'(i);
    logic          we;
    logic [AW-1:0] waddr;
    logic [ W-1:0] wdata;
    logic          re;
    logic [AW-1:0] raddr;
    logic [ W-1:0] rdata;
    logic          dbg_req;
    logic [AW-1:0] dbg_addr;
    logic          seen_read = 1'b0;
    logic [ 255:0] wide;

    always @(negedge clk) begin
      rnd = xorshift(rnd);
      if (cycle < D) begin
        we       = 1'b1;
        waddr    = AW'(cycle);
        re       = 1'b0;
        raddr    = '0;
        dbg_req  = 1'b0;
        dbg_addr = '0;
      end else begin
        we       = rnd[0];
        waddr    = AW'(below(rnd[31:16], D));
        re       = rnd[1] | rnd[2];
        // Reads of the address being written (old data) in about one cycle of eight.
        raddr    = (rnd[10:8] == 3'd0) ? waddr : AW'(below(rnd[63:48], D));
        dbg_req  = (rnd[7:4] == 4'd0) && (cycle >= INIT_CYCLES);
        dbg_addr = AW'(below(rnd[47:32], D));
      end
      for (int unsigned b = 0; b < 256; b += 64) begin
        rnd = xorshift(rnd);
        wide[b+:64] = rnd;
      end
      wdata = W'(wide);
      if (cycle >= INIT_CYCLES && seen_read) begin
        $fdisplay(fd, "%0d 2p%0d %h", cycle, i, rdata);
      end
      if (cycle >= INIT_CYCLES && (dbg_req || re)) begin
        seen_read = 1'b1;
      end
    end

    amp_ram_1r1w #(
      .DEPTH(D),
      .WIDTH(W)
    ) u_ram (
      .clk_i     (clk),
      .we_i      (we),
      .waddr_i   (waddr),
      .wdata_i   (wdata),
      .re_i      (re),
      .raddr_i   (raddr),
      .rdata_o   (rdata),
      .dbg_req_i (dbg_req),
      .dbg_addr_i(dbg_addr)
    );
  end
  /* verilator lint_on BLKSEQ */
endmodule : amp_nl_ram_tb
