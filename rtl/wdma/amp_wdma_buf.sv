// amp_wdma_buf: per-port burst buffer of the write DMA.
// Holds the packed words of one port in a ring of BUF_BEATS words (amp_ram_1r1w, strobes and
// data per word) and the closed bursts in a descriptor queue of DESC_DEPTH entries.
// Space is reserved ahead of the writes: the packer reserves a word and a descriptor in its
// stage 1 (rsv_word_i, rsv_desc_i) and writes them three cycles later, so the writes never find
// the buffer full. space_ok_o is high while at least one word and one descriptor are neither
// used nor reserved. A word is freed when the W engine reads it; a descriptor when the arbiter
// takes it. Read data (rd_word_o) follows rd_en_i by one cycle and holds until the next read.
// The words of a burst are written before its descriptor is pushed, and a descriptor is visible
// one cycle after its push, so a granted burst never reads a word not yet written.
module amp_wdma_buf #(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned BUF_BEATS  = 16,
  parameter  int unsigned DESC_DEPTH = 4,
  parameter  int unsigned BDESC_W    = 48,
  localparam int unsigned WORD_W     = DATA_BYTES * 9  // {strobes, data}
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  // Reservation (packer stage 1)
  output logic               space_ok_o,
  input  logic               rsv_word_i,
  input  logic               rsv_desc_i,
  // Word and descriptor writes (packer stage 4)
  input  logic               wr_valid_i,
  input  logic [ WORD_W-1:0] wr_word_i,
  input  logic               desc_push_i,
  input  logic [BDESC_W-1:0] desc_i,
  // Descriptor queue head (arbiter)
  output logic               desc_valid_o,
  output logic [BDESC_W-1:0] desc_o,
  input  logic               desc_pop_i,
  // Word reads (W engine)
  input  logic               rd_en_i,
  output logic [ WORD_W-1:0] rd_word_o
);
  localparam int unsigned PTR_W = $clog2(BUF_BEATS);
  localparam int unsigned WCNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned DCNT_W = $clog2(DESC_DEPTH + 1);

  initial begin
    if (BUF_BEATS < 2 || (BUF_BEATS & (BUF_BEATS - 1)) != 0) begin
      $error("amp_wdma_buf: BUF_BEATS must be a power of two, at least 2");
    end
    if (DESC_DEPTH < 1) $error("amp_wdma_buf: DESC_DEPTH must be at least 1");
  end

  logic [WCNT_W-1:0] word_free_q;  // words neither written and unread nor reserved
  logic [DCNT_W-1:0] desc_free_q;  // descriptors neither queued nor reserved
  logic [ PTR_W-1:0] wr_ptr_q;
  logic [ PTR_W-1:0] rd_ptr_q;
  logic              desc_push_ready;
  logic [DCNT_W-1:0] desc_level;

  assign space_ok_o = (word_free_q != '0) & (desc_free_q != '0);

  // Space counters: one reservation and one release of each kind per cycle at most.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_free_q <= WCNT_W'(BUF_BEATS);
      desc_free_q <= DCNT_W'(DESC_DEPTH);
    end else begin
      if (rsv_word_i && !rd_en_i) begin
        word_free_q <= word_free_q - 1'b1;
      end else if (rd_en_i && !rsv_word_i) begin
        word_free_q <= word_free_q + 1'b1;
      end
      if (rsv_desc_i && !desc_pop_i) begin
        desc_free_q <= desc_free_q - 1'b1;
      end else if (desc_pop_i && !rsv_desc_i) begin
        desc_free_q <= desc_free_q + 1'b1;
      end
    end
  end

  // Ring pointers (BUF_BEATS is a power of two, so they wrap by overflow).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (wr_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_en_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  amp_ram_1r1w #(
    .DEPTH(BUF_BEATS),
    .WIDTH(WORD_W)
  ) u_ram (
    .clk_i     (clk_i),
    .we_i      (wr_valid_i),
    .waddr_i   (wr_ptr_q),
    .wdata_i   (wr_word_i),
    .re_i      (rd_en_i),
    .raddr_i   (rd_ptr_q),
    .rdata_o   (rd_word_o),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  amp_fifo_sync #(
    .WIDTH(BDESC_W),
    .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(desc_push_i),
    .push_ready_o(desc_push_ready),
    .push_data_i (desc_i),
    .pop_valid_o (desc_valid_o),
    .pop_ready_i (desc_pop_i),
    .pop_data_o  (desc_o),
    .level_o     (desc_level)
  );
endmodule : amp_wdma_buf
