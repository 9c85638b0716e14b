// amp_seg_pbuf_rd: prime buffer reader of one feeder. On start it reads the words 0 .. words-1
// of its entry in order, each only once it is written (word < wcnt), and forms the tail's beats:
// beat j is entry bytes shift + j * DATA_BYTES onwards (min(DATA_BYTES, bytes left) of them),
// the upper bytes of word j and the lower shift bytes of word j + 1, by a byte shift of the two
// words; the last beat comes from the last word alone when that word holds all its bytes. A
// word that is not written while the entry's writer has ended with a read error gives one error
// beat (err, last) with the writer's response in its place. clear_i (the stream's early end)
// stops the reader at once.
// Handshakes: req_o/gnt_i per word read (the entry's port may be taken by a write; the read
// waits); data_i is the word read, the cycle after the grant; out valid/ready, registered.
// Latency: a word is read, captured and its beat registered in two cycles; one beat at most
// every three cycles (a beat waits in the output register until taken).
module amp_seg_pbuf_rd
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned WORDS      = 256,
  parameter  int unsigned LEN_BITS   = 14,
  localparam int unsigned LD         = $clog2(DATA_BYTES),
  localparam int unsigned WADDR_W    = $clog2(WORDS),
  localparam int unsigned WCNT_W     = $clog2(WORDS + 1),
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // Start of a tail (pulse) with its geometry; clear (pulse) ends it early
  input  logic                    start_i,
  input  logic [          LD-1:0] shift_i,
  input  logic [    LEN_BITS-1:0] tail_i,
  input  logic [      WCNT_W-1:0] words_i,
  input  logic                    clear_i,
  // Word reads of the entry and its write state
  output logic                    req_o,
  output logic [     WADDR_W-1:0] addr_o,
  input  logic                    gnt_i,
  input  logic [DATA_BYTES*8-1:0] data_i,
  input  logic [      WCNT_W-1:0] wcnt_i,
  input  logic                    wend_err_i,
  input  logic [             1:0] wresp_i,
  // Tail beats
  output logic                    out_valid_o,
  input  logic                    out_ready_i,
  output logic [DATA_BYTES*8-1:0] out_data_o,
  output logic [       CNT_W-1:0] out_nbytes_o,
  output logic                    out_last_o,
  output logic                    out_err_o,
  output logic [             1:0] out_resp_o
);
  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,  // no tail
    RD_WORD  = 2'd1,  // read the next word once it is written and the output register is free
    RD_CAP   = 2'd2,  // the word read is on data_i: form a beat
    RD_FLUSH = 2'd3   // the last beat from the last word alone
  } rd_state_e;

  rd_state_e                      state_q;
  logic      [        WCNT_W-1:0] w_q;  // next word to read
  logic      [        WCNT_W-1:0] words_q;
  logic      [            LD-1:0] shift_q;
  logic      [      LEN_BITS-1:0] rem_q;  // tail bytes not yet in a beat
  logic                           have_lo_q;  // lo_q holds the previous word
  logic      [  DATA_BYTES*8-1:0] lo_q;
  logic                           out_valid_q;
  logic      [  DATA_BYTES*8-1:0] out_data_q;
  logic      [         CNT_W-1:0] out_nbytes_q;
  logic                           out_last_q;
  logic                           out_err_q;
  logic      [               1:0] out_resp_q;
  logic      [2*DATA_BYTES*8-1:0] pair;
  logic      [  DATA_BYTES*8-1:0] beat_pair;
  logic      [  DATA_BYTES*8-1:0] beat_lo;
  logic      [         CNT_W-1:0] beat_nbytes;
  logic                           beat_last;
  logic                           out_fire;
  logic                           written;
  logic                           emit_cap;

  // The tail's next beat: its bytes start at byte shift of the older word.
  assign pair        = {data_i, lo_q};
  assign beat_pair   = pair[(32'(shift_q)*8)+:DATA_BYTES*8];
  assign beat_lo     = lo_q >> (32'(shift_q) * 8);
  assign beat_nbytes = (rem_q >= LEN_BITS'(DATA_BYTES)) ? CNT_W'(DATA_BYTES) : CNT_W'(rem_q);
  assign beat_last   = (rem_q <= LEN_BITS'(DATA_BYTES));
  assign written     = (w_q < wcnt_i);
  assign emit_cap    = (state_q == RD_CAP) & have_lo_q;
  assign out_fire    = out_valid_q & out_ready_i;

  assign req_o       = (state_q == RD_WORD) & ~out_valid_q & written & ~clear_i;
  assign addr_o      = WADDR_W'(w_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= RD_IDLE;
      out_valid_q <= 1'b0;
      have_lo_q   <= 1'b0;
      w_q         <= '0;
    end else if (clear_i) begin
      state_q     <= RD_IDLE;
      out_valid_q <= 1'b0;
      have_lo_q   <= 1'b0;
    end else begin
      if (out_fire) begin
        out_valid_q <= 1'b0;
      end
      unique case (state_q)
        RD_IDLE: begin
          if (start_i) begin
            state_q   <= RD_WORD;
            w_q       <= '0;
            have_lo_q <= 1'b0;
          end
        end
        RD_WORD: begin
          if (req_o && gnt_i) begin
            state_q <= RD_CAP;
            w_q     <= w_q + 1'b1;
          end else if (!out_valid_q && !written && wend_err_i) begin
            // The writer ended on a read error before this word: one error beat ends the tail.
            out_valid_q <= 1'b1;
            state_q     <= RD_IDLE;
          end
        end
        RD_CAP: begin
          have_lo_q <= 1'b1;
          if (emit_cap) begin
            out_valid_q <= 1'b1;
          end
          if (emit_cap && beat_last) begin
            state_q <= RD_IDLE;
          end else if (w_q == words_q) begin
            state_q <= RD_FLUSH;
          end else begin
            state_q <= RD_WORD;
          end
        end
        RD_FLUSH: begin
          if (!out_valid_q) begin
            out_valid_q <= 1'b1;
            state_q     <= RD_IDLE;
          end
        end
        default: begin
          state_q <= RD_IDLE;
        end
      endcase
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == RD_IDLE) begin
      words_q <= words_i;
      shift_q <= shift_i;
      rem_q   <= tail_i;
    end else if (emit_cap) begin
      rem_q <= rem_q - LEN_BITS'(beat_nbytes);
    end
    if (state_q == RD_CAP) begin
      lo_q <= data_i;
    end
    if (emit_cap) begin
      out_data_q   <= beat_pair;
      out_nbytes_q <= beat_nbytes;
      out_last_q   <= beat_last;
      out_err_q    <= 1'b0;
      out_resp_q   <= AXI_RESP_OKAY;
    end else if (state_q == RD_FLUSH && !out_valid_q) begin
      out_data_q   <= beat_lo;
      out_nbytes_q <= CNT_W'(rem_q);
      out_last_q   <= 1'b1;
      out_err_q    <= 1'b0;
      out_resp_q   <= AXI_RESP_OKAY;
    end else if (state_q == RD_WORD && !req_o && !out_valid_q && !written && wend_err_i) begin
      out_nbytes_q <= '0;
      out_last_q   <= 1'b1;
      out_err_q    <= 1'b1;
      out_resp_q   <= wresp_i;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_data_o   = out_data_q;
  assign out_nbytes_o = out_nbytes_q;
  assign out_last_o   = out_last_q;
  assign out_err_o    = out_err_q;
  assign out_resp_o   = out_resp_q;
endmodule : amp_seg_pbuf_rd
