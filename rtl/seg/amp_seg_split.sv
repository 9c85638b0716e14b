// amp_seg_split: segment split of a compress job (compression page, "Segment split"). On load_i
// it takes src_len N, the lanes field and the prime; four registered steps give the segment
// count n, the prime p, the stagger step D = N >> STAGGER_SHIFT, T and W. It then offers the
// segments in order k = 0 .. n-1 (seg_valid_o): start, length, prime, bytes after the segment,
// first and last flags. seg_next_i takes the offered segment; cancel_i drops the rest. Every
// step is an add of two or three registered values or a shift (no multiply, no divide).
// Latency: segment 0 five cycles after load_i; each next segment three cycles after seg_next_i.
module amp_seg_split
  import amp_pkg::*;
  import amp_seg_pkg::*;
#(
  parameter int unsigned NUM_CLANES = 4,
  parameter int unsigned CWIN_BYTES = 32768
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Job
  input  logic                 load_i,
  input  logic [    LEN_W-1:0] src_len_i,
  input  logic [          2:0] lanes_i,
  input  logic [         31:0] prime_i,
  output logic                 busy_o,       // a job is being split or has segments left
  output logic [SEG_CNT_W-1:0] seg_cnt_o,    // n, valid from the cycle segment 0 is offered
  // Segments
  output logic                 seg_valid_o,
  input  logic                 seg_next_i,
  input  logic                 cancel_i,
  output logic [    LEN_W-1:0] seg_start_o,
  output logic [    LEN_W-1:0] seg_len_o,
  output logic [    LEN_W-1:0] seg_prime_o,
  output logic [    LEN_W-1:0] seg_after_o,
  output logic [SEG_IDX_W-1:0] seg_idx_o,
  output logic                 seg_first_o,
  output logic                 seg_last_o
);
  typedef enum logic [3:0] {
    SP_IDLE  = 4'd0,  // no job
    SP_COUNT = 4'd1,  // n, p, D
    SP_PROD  = 4'd2,  // (n - 1) * p and D * n(n-1)/2
    SP_TOTAL = 4'd3,  // T
    SP_WORK  = 4'd4,  // W, segment 0
    SP_START = 4'd5,  // start of the next segment
    SP_LEN   = 4'd6,  // its length
    SP_AFTER = 4'd7,  // bytes after it
    SP_OFFER = 4'd8   // segment offered
  } split_state_e;

  localparam int unsigned R_MAX = NUM_CLANES;
  localparam logic [LEN_W-1:0] SEG_MIN2 = LEN_W'(2 * SEG_MIN);
  localparam logic [LEN_W-1:0] SEG_MIN4 = LEN_W'(4 * SEG_MIN);
  localparam logic [LEN_W-1:0] WIN = LEN_W'(CWIN_BYTES);

  split_state_e             state_q;
  logic         [LEN_W-1:0] n_len_q;  // N
  logic         [      2:0] lanes_q;
  logic         [     31:0] prime_q;
  logic         [      2:0] n_q;
  logic         [LEN_W-1:0] p_q;
  logic         [LEN_W-1:0] d_q;
  logic         [LEN_W-1:0] pn_q;  // (n - 1) * p
  logic         [LEN_W-1:0] dn_q;  // D * n(n-1)/2
  logic         [LEN_W-1:0] t_q;
  logic         [LEN_W-1:0] w_dp_q;  // W + D - p, the length of segment 1
  logic         [      1:0] k_q;
  logic         [LEN_W-1:0] start_q;
  logic         [LEN_W-1:0] len_q;
  logic         [LEN_W-1:0] after_q;
  logic         [LEN_W-1:0] rem_q;  // N - start of the next segment
  logic         [      2:0] r;
  logic         [      2:0] n_d;
  logic                     last_k;

  // -------------------------------------------------------------------------------------------
  // Count, prime, stagger step (from the registered job)
  // -------------------------------------------------------------------------------------------
  always_comb begin
    if (lanes_q == LANES_AUTO || 32'(lanes_q) > R_MAX) begin
      r = 3'(R_MAX);
    end else begin
      r = lanes_q;
    end
    if (r >= 3'd4 && n_len_q >= SEG_MIN4) begin
      n_d = 3'd4;
    end else if (r >= 3'd2 && n_len_q >= SEG_MIN2) begin
      n_d = 3'd2;
    end else begin
      n_d = 3'd1;
    end
  end

  assign last_k = (3'(k_q) + 3'd1 == n_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SP_IDLE;
    end else if (cancel_i) begin
      state_q <= SP_IDLE;
    end else begin
      unique case (state_q)
        SP_IDLE:  if (load_i) state_q <= SP_COUNT;
        SP_COUNT: state_q <= SP_PROD;
        SP_PROD:  state_q <= SP_TOTAL;
        SP_TOTAL: state_q <= SP_WORK;
        SP_WORK:  state_q <= SP_OFFER;
        SP_START: state_q <= SP_LEN;
        SP_LEN:   state_q <= SP_AFTER;
        SP_AFTER: state_q <= SP_OFFER;
        SP_OFFER: if (seg_next_i) state_q <= last_k ? SP_IDLE : SP_START;
        default:  state_q <= SP_IDLE;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Datapath
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load_i && state_q == SP_IDLE) begin
      n_len_q <= src_len_i;
      lanes_q <= lanes_i;
      prime_q <= prime_i;
    end
    if (state_q == SP_COUNT) begin
      n_q <= n_d;
      p_q <= (n_d == 3'd1) ? '0 : ((LEN_W'(prime_q) > WIN) ? WIN : LEN_W'(prime_q));
      d_q <= n_len_q >> SEG_STAGGER_SHIFT;
    end
    if (state_q == SP_PROD) begin
      unique case (n_q)
        3'd4: begin
          pn_q <= p_q + (p_q << 1);
          dn_q <= (d_q << 2) + (d_q << 1);
        end
        3'd2: begin
          pn_q <= p_q;
          dn_q <= d_q;
        end
        default: begin
          pn_q <= '0;
          dn_q <= '0;
        end
      endcase
    end
    if (state_q == SP_TOTAL) begin
      t_q <= n_len_q + pn_q - dn_q;
    end
    // Segment 0: W (n > 1) or N (n = 1); W + D - p kept for segment 1.
    if (state_q == SP_WORK) begin
      k_q     <= '0;
      start_q <= '0;
      unique case (n_q)
        3'd4:    len_q <= t_q >> 2;
        3'd2:    len_q <= t_q >> 1;
        default: len_q <= t_q;
      endcase
      unique case (n_q)
        3'd4:    after_q <= n_len_q - (t_q >> 2);
        3'd2:    after_q <= n_len_q - (t_q >> 1);
        default: after_q <= '0;
      endcase
    end
    if (state_q == SP_OFFER && seg_next_i) begin
      k_q     <= k_q + 2'd1;
      start_q <= start_q + len_q;
      if (k_q == 2'd0) begin
        w_dp_q <= len_q + d_q - p_q;
      end
    end
    if (state_q == SP_LEN) begin
      rem_q <= n_len_q - start_q;
      if (last_k) begin
        len_q <= n_len_q - start_q;
      end else if (k_q == 2'd1) begin
        len_q <= w_dp_q;
      end else begin
        len_q <= len_q + d_q;
      end
    end
    if (state_q == SP_AFTER) begin
      after_q <= rem_q - len_q;
    end
  end

  assign busy_o      = (state_q != SP_IDLE);
  assign seg_cnt_o   = SEG_CNT_W'(n_q);
  assign seg_valid_o = (state_q == SP_OFFER);
  assign seg_start_o = start_q;
  assign seg_len_o   = len_q;
  assign seg_prime_o = (k_q == 2'd0) ? '0 : p_q;
  assign seg_after_o = after_q;
  assign seg_idx_o   = SEG_IDX_W'(k_q);
  assign seg_first_o = (k_q == 2'd0);
  assign seg_last_o  = last_k;
endmodule : amp_seg_split
