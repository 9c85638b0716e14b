// amp_mlane_sel_chk: bound checker of the lane's selector and history reads (passive).
// Checks: every history read has rows below HROWS, the second row one above the first
// (wrapped), and reads the word of P_{y+1} - d (new match) or the word after the previous read
// (continuing match), counted here in linear word numbers from the segment start; that word is
// at least 0, not yet overwritten (fewer than HWORDS words written after it) and the words the
// compare needs are written; an open match has a distance of 1 .. WIN and closes with a length
// of 2W .. 258 (the 2W stored bytes give every shorter length); a match open in the segment's
// last window is not in a window its stored bytes cover, so it closes there (also after an
// early end of the byte stream). Reset disables every property.
module amp_mlane_sel_chk #(
  parameter  int unsigned W      = 8,
  parameter  int unsigned WIN    = 32768,
  localparam int unsigned LW     = $clog2(W),
  localparam int unsigned KMAX   = 32,
  localparam int unsigned HWORDS = WIN / W + KMAX,
  localparam int unsigned HROWS  = HWORDS / 4,
  localparam int unsigned ROW_W  = $clog2(HROWS)
) (
  input logic             clk_i,
  input logic             rst_ni,
  // Assembler
  input logic             start_i,      // segment start
  input logic [      1:0] words,        // history words taken in this cycle (0, 1 or 2)
  input logic             last_seen_q,  // the segment's last beat is in
  // Selector
  input logic             adv,          // a window is consumed
  input logic [      1:0] rec_words,    // history words of the consumed window (2: prime)
  input logic             new_rd,
  input logic             cont_rd,
  input logic [     15:0] ex_d,         // distance of the chain's open match
  input logic             hr_re,
  input logic [      1:0] hr_abank,
  input logic [ROW_W-1:0] hr_row0,
  input logic [ROW_W-1:0] hr_row1,
  input logic             rec_last,
  input logic             st_open_q,
  input logic [     15:0] m_d_q,
  input logic             covered,
  input logic             ends,
  input logic [     LW:0] e,
  input logic [      8:0] m_lws_q
);
  logic [31:0] written_q;  // history words written in this segment
  logic [31:0] y_q;  // windows consumed in this segment
  logic [31:0] a_last_q;  // linear word of the last issued read
  logic [31:0] a_new;
  logic [31:0] a_issue;
  logic [15:0] dq;

  assign dq    = (ex_d + 16'(W - 1)) >> LW;
  assign a_new = y_q + 32'd1 - 32'(dq);

  always_comb begin
    a_issue = a_last_q + 32'd1;
    if (adv && new_rd) begin
      a_issue = a_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      written_q <= '0;
      y_q       <= '0;
    end else begin
      written_q <= written_q + 32'(words);
      if (adv) y_q <= rec_last ? '0 : y_q + 32'(rec_words);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hr_re) a_last_q <= a_issue;
  end

  a_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hr_re |-> (32'(hr_row0) < HROWS) && (32'(hr_row1) < HROWS) &&
              (32'(hr_row1) == ((32'(hr_row0) + 1) % HROWS)));

  a_read_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hr_re |-> ((32'(hr_row0) * 4 + 32'(hr_abank)) == (a_issue % HWORDS)));

  a_read_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hr_re |-> adv && (new_rd || cont_rd));

  a_word_resident :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hr_re |-> !a_issue[31] && (written_q <= a_issue + HWORDS));

  a_words_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adv && new_rd && (ex_d >= 16'(W)) |-> (y_q + 32'd1 < written_q) || last_seen_q);

  a_open_dist :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_open_q |-> (m_d_q >= 16'd1) && (32'(m_d_q) <= WIN));

  a_last_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adv && rec_last && st_open_q |-> !covered && ends);

  a_close_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    adv && ends |-> ((m_lws_q + 9'(e)) >= 9'(2 * W)) && ((m_lws_q + 9'(e)) <= 9'd258));
endmodule : amp_mlane_sel_chk
