// amp_seg_split: segment split of a compress job (compression page, "Segment split"). On load_i
// it takes src_len N, the lanes field and the prime. Registered steps give the requested count
// r and the clamped prime p, the count thresholds A * SEG_MIN + B * p of the count rows
// (constants of amp_seg_pkg; B * p a shift-add), the segment count n (the first row of r that N
// reaches, else 1; p is not used when n = 1), (n - 1) * p and the total work
// T = N + (n - 1) * p. It then offers the segments in order k = 0 .. n-1 (seg_valid_o): each
// needs T * w[n][k] (a 33 x 10 bit product in two halves of 16 and 17 bits, then their sum),
// work_k = (T * w) >> WGT_SHIFT, the length
// (work_0; work_k - p; the last takes the rest) and the bytes after the segment. seg_next_i
// takes the offered segment; cancel_i drops the rest. No divide or modulo.
// Latency: segment 0 ten cycles after load_i; each next segment five cycles after seg_next_i.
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
    SP_PRIME = 4'd1,  // r and the clamped prime
    SP_THR   = 4'd2,  // thresholds of r's rows
    SP_COUNT = 4'd3,  // n and p
    SP_PN    = 4'd4,  // (n - 1) * p
    SP_TOTAL = 4'd5,  // T
    SP_MUL   = 4'd6,  // the two halves of T * w[n][k]
    SP_WORK  = 4'd7,  // work_k, N - start
    SP_LEN   = 4'd8,  // length of segment k
    SP_AFTER = 4'd9,  // bytes after it
    SP_OFFER = 4'd10  // segment offered
  } split_state_e;

  localparam int unsigned R_MAX = NUM_CLANES;
  localparam int unsigned T_W = LEN_W + 1;  // N + (n - 1) * p
  localparam int unsigned HALF_W = T_W - 16;  // high half of T
  localparam int unsigned PROD_W = T_W + WGT_W;
  localparam logic [LEN_W-1:0] WIN = LEN_W'(CWIN_BYTES);
  localparam int unsigned THR_W = LEN_W + 4;  // A * SEG_MIN + B * p: below 2^21 (A, B < 32)

  if (2 * NUM_CLANES > SEG_MAX_ALL) begin : g_bad_lanes
    $error("amp_seg_split: 2 * NUM_CLANES segments exceed SEG_MAX_ALL");
  end
  // Every selectable row: A and B below 32 (THR_W), at most 2 * r segments, weights summing to
  // 2^WGT_SHIFT.
  for (genvar i = 0; i < SEG_ROWS4; i++) begin : g_chk4
    if (SEG_ROW4_A[i] >= 32 || SEG_ROW4_B[i] >= 32 || SEG_ROW4_N[i] > 8 || SEG_ROW4_N[i] < 2 ||
        seg_weight_sum(
            SEG_CNT_W'(SEG_ROW4_N[i])
        ) != 1024) begin : g_bad_row
      $error("amp_seg_split: count row of r = 4 out of range or its weights do not sum to 1024");
    end
  end
  for (genvar i = 0; i < SEG_ROWS2; i++) begin : g_chk2
    if (SEG_ROW2_A[i] >= 32 || SEG_ROW2_B[i] >= 32 || SEG_ROW2_N[i] > 4 || SEG_ROW2_N[i] < 2 ||
        seg_weight_sum(
            SEG_CNT_W'(SEG_ROW2_N[i])
        ) != 1024) begin : g_bad_row
      $error("amp_seg_split: count row of r = 2 out of range or its weights do not sum to 1024");
    end
  end

  split_state_e                               state_q;
  logic         [       LEN_W-1:0]            n_len_q;  // N
  logic         [             2:0]            lanes_q;
  logic         [            31:0]            prime_q;
  logic         [             2:0]            r_q;
  logic         [       LEN_W-1:0]            pfull_q;  // min(prime, CWIN_BYTES)
  logic         [   SEG_ROWS4-1:0][THR_W-1:0] thr4_q;  // thresholds of the rows of r = 4
  logic         [   SEG_ROWS2-1:0][THR_W-1:0] thr2_q;  // thresholds of the rows of r = 2
  logic         [   SEG_CNT_W-1:0]            n_q;
  logic         [       LEN_W-1:0]            p_q;
  logic         [       LEN_W-1:0]            pn_q;  // (n - 1) * p
  logic         [         T_W-1:0]            t_q;
  logic         [   SEG_IDX_W-1:0]            k_q;
  logic         [    16+WGT_W-1:0]            mul_lo_q;
  logic         [HALF_W+WGT_W-1:0]            mul_hi_q;
  logic         [       LEN_W-1:0]            work_q;
  logic         [       LEN_W-1:0]            start_q;
  logic         [       LEN_W-1:0]            len_q;
  logic         [       LEN_W-1:0]            after_q;
  logic         [       LEN_W-1:0]            rem_q;  // N - start of the segment
  logic         [             2:0]            r;
  logic         [   SEG_CNT_W-1:0]            n_d;
  logic         [       WGT_W-1:0]            wgt;
  logic         [      PROD_W-1:0]            prod;
  logic                                       last_k;

  // -------------------------------------------------------------------------------------------
  // Requested count, count rows, weight
  // -------------------------------------------------------------------------------------------
  always_comb begin
    if (lanes_q == LANES_AUTO || 32'(lanes_q) > R_MAX) begin
      r = 3'(R_MAX);
    end else begin
      r = lanes_q;
    end
  end

  // The first row of r whose threshold N reaches gives n; none gives 1.
  always_comb begin
    n_d = SEG_CNT_W'(1);
    if (r_q >= 3'd4) begin
      for (int i = SEG_ROWS4 - 1; i >= 0; i--) begin
        if (THR_W'(n_len_q) >= thr4_q[i]) begin
          n_d = SEG_CNT_W'(SEG_ROW4_N[i]);
        end
      end
    end else if (r_q >= 3'd2) begin
      for (int i = SEG_ROWS2 - 1; i >= 0; i--) begin
        if (THR_W'(n_len_q) >= thr2_q[i]) begin
          n_d = SEG_CNT_W'(SEG_ROW2_N[i]);
        end
      end
    end
  end

  assign wgt = seg_weight(n_q, k_q);
  assign prod = PROD_W'(mul_lo_q) + (PROD_W'(mul_hi_q) << 16);
  assign last_k = (SEG_CNT_W'(k_q) + 1'b1 == n_q);

  // -------------------------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SP_IDLE;
    end else if (cancel_i) begin
      state_q <= SP_IDLE;
    end else begin
      unique case (state_q)
        SP_IDLE:  if (load_i) state_q <= SP_PRIME;
        SP_PRIME: state_q <= SP_THR;
        SP_THR:   state_q <= SP_COUNT;
        SP_COUNT: state_q <= SP_PN;
        SP_PN:    state_q <= SP_TOTAL;
        SP_TOTAL: state_q <= SP_MUL;
        SP_MUL:   state_q <= SP_WORK;
        SP_WORK:  state_q <= SP_LEN;
        SP_LEN:   state_q <= SP_AFTER;
        SP_AFTER: state_q <= SP_OFFER;
        SP_OFFER: if (seg_next_i) state_q <= last_k ? SP_IDLE : SP_MUL;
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
    if (state_q == SP_PRIME) begin
      r_q     <= r;
      pfull_q <= (LEN_W'(prime_q) > WIN) ? WIN : LEN_W'(prime_q);
    end
    // A * SEG_MIN + B * p: constant A and B per row (a shift-add of p, one add).
    if (state_q == SP_THR) begin
      for (int i = 0; i < SEG_ROWS4; i++) begin
        thr4_q[i] <= THR_W'(SEG_ROW4_A[i] * SEG_MIN) + THR_W'(SEG_ROW4_B[i]) * THR_W'(pfull_q);
      end
      for (int i = 0; i < SEG_ROWS2; i++) begin
        thr2_q[i] <= THR_W'(SEG_ROW2_A[i] * SEG_MIN) + THR_W'(SEG_ROW2_B[i]) * THR_W'(pfull_q);
      end
    end
    if (state_q == SP_COUNT) begin
      n_q <= n_d;
      p_q <= (n_d == SEG_CNT_W'(1)) ? '0 : pfull_q;
    end
    // (n - 1) * p: a 3-bit by 16-bit product.
    if (state_q == SP_PN) begin
      pn_q <= LEN_W'(n_q - 1'b1) * p_q;
    end
    if (state_q == SP_TOTAL) begin
      t_q     <= T_W'(n_len_q) + T_W'(pn_q);
      k_q     <= '0;
      start_q <= '0;
    end
    if (state_q == SP_MUL) begin
      mul_lo_q <= (16 + WGT_W)'(t_q[15:0]) * (16 + WGT_W)'(wgt);
      mul_hi_q <= (HALF_W + WGT_W)'(t_q[T_W-1:16]) * (HALF_W + WGT_W)'(wgt);
    end
    if (state_q == SP_WORK) begin
      work_q <= LEN_W'(prod >> WGT_SHIFT);
      rem_q  <= n_len_q - start_q;
    end
    if (state_q == SP_LEN) begin
      if (last_k) begin
        len_q <= rem_q;
      end else if (k_q == '0) begin
        len_q <= work_q;
      end else begin
        len_q <= work_q - p_q;
      end
    end
    if (state_q == SP_AFTER) begin
      after_q <= rem_q - len_q;
    end
    if (state_q == SP_OFFER && seg_next_i) begin
      k_q     <= k_q + 1'b1;
      start_q <= start_q + len_q;
    end
  end

  assign busy_o      = (state_q != SP_IDLE);
  assign seg_cnt_o   = n_q;
  assign seg_valid_o = (state_q == SP_OFFER);
  assign seg_start_o = start_q;
  assign seg_len_o   = len_q;
  assign seg_prime_o = (k_q == '0) ? '0 : p_q;
  assign seg_after_o = after_q;
  assign seg_idx_o   = k_q;
  assign seg_first_o = (k_q == '0);
  assign seg_last_o  = last_k;
endmodule : amp_seg_split
