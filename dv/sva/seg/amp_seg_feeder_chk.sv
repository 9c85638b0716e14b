// amp_seg_feeder_chk: checker bound to every amp_seg_feeder, written from the segment unit page
// (feeder) and the match-lane byte port of the conveyor. The feeder takes up to two segments
// (start valid/ready) and streams them to the lane in start order; the checker keeps the
// started segments' prime_len and seg_len and counts the bytes of the oldest one's stream.
// With PRIME_BYTES = 2 * CLANE_BYTES a stream carries its prime_len prime bytes in beats of
// PRIME_BYTES (the last prime beat the rest), then its seg_len segment bytes in beats of
// CLANE_BYTES (the last the rest); no beat carries both; last marks the final beat. With
// PRIME_BYTES = CLANE_BYTES every beat but the last carries CLANE_BYTES. Either way a stream may
// end early (read error or stop: a last beat, possibly empty, before all its bytes). Asserted
// besides: lane beats held stable until ready; no beat while no started segment is streaming;
// at most two segments started and not ended; read commands held stable until ready and never
// empty; read returns of at most DATA_BYTES; after a read port abort no command until the port
// has been idle. Covers: a prime beat, a segment's first beat after its prime, a second segment
// started while one streams, an early end.
module amp_seg_feeder_chk
  import amp_pkg::*;
#(
  parameter  int unsigned CLANE_BYTES = 8,
  parameter  int unsigned DATA_BYTES  = 32,
  parameter  int unsigned PRIME_BYTES = CLANE_BYTES,
  localparam int unsigned CNT_W       = $clog2(DATA_BYTES + 1),
  localparam int unsigned LCNT_W      = $clog2(PRIME_BYTES + 1)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  // Start
  input logic                         start_valid_i,
  input logic                         start_ready_o,
  input seg_cmd_t                     start_cmd_i,
  // Read command and return
  input logic                         cmd_valid,
  input logic                         cmd_ready,
  input logic     [   AXI_ADDR_W-1:0] cmd_addr,
  input logic     [        LEN_W-1:0] cmd_len,
  input logic     [        TAG_W-1:0] cmd_tag,
  input logic                         cmd_gather,
  input logic     [             15:0] cmd_gather_cnt,
  input logic     [        LEN_W-1:0] cmd_skip,
  input logic                         rsp_valid,
  input logic     [        CNT_W-1:0] rsp_nbytes,
  input logic                         rd_abort,
  input logic                         rd_idle,
  // Lane beats
  input logic                         bytes_valid,
  input logic                         bytes_ready,
  input logic     [PRIME_BYTES*8-1:0] bytes_data,
  input logic     [       LCNT_W-1:0] bytes_nbytes,
  input logic                         bytes_last
);
  localparam bit WIDE = (PRIME_BYTES != CLANE_BYTES);
  localparam int unsigned IN_FLIGHT = 2;

  logic [LEN_W-1:0] prime_q[IN_FLIGHT];
  logic [LEN_W-1:0] len_q[IN_FLIGHT];
  logic [1:0] started_q;  // segments started, modulo 4
  logic [1:0] ended_q;  // streams ended (last beat taken), modulo 4
  logic [1:0] open_n;
  logic [LEN_W-1:0] fed_q;  // bytes of the oldest stream taken so far
  logic need_idle_q;  // the read port was aborted and not yet seen idle
  logic start_fire;
  logic beat_fire;
  logic [LEN_W-1:0] head_prime;
  logic [LEN_W-1:0] head_len;
  logic in_prime;
  logic [LEN_W-1:0] rest;
  logic [LEN_W-1:0] full_n;  // bytes of a full beat of the current kind
  logic [LEN_W-1:0] want_n;  // bytes of the current beat when the stream does not end early
  logic [LEN_W-1:0] beat_n;
  logic beat_ends;

  assign start_fire = start_valid_i && start_ready_o;
  assign beat_fire  = bytes_valid && bytes_ready;
  assign open_n     = started_q - ended_q;
  assign head_prime = prime_q[ended_q[0]];
  assign head_len   = len_q[ended_q[0]];
  assign beat_n     = LEN_W'(bytes_nbytes);

  // Bytes of the current beat by the port's rule: prime beats first (wide port only), then
  // segment beats; rest counts the bytes of the current kind still due.
  always_comb begin
    in_prime = WIDE && (fed_q < head_prime);
    if (in_prime) begin
      rest   = head_prime - fed_q;
      full_n = LEN_W'(PRIME_BYTES);
    end else begin
      rest   = head_prime + head_len - fed_q;
      full_n = LEN_W'(CLANE_BYTES);
    end
    want_n = (rest < full_n) ? rest : full_n;
    beat_ends = !in_prime && (want_n == rest);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= '0;
      ended_q   <= '0;
      fed_q     <= '0;
    end else begin
      if (start_fire) started_q <= started_q + 1'b1;
      if (beat_fire && bytes_last) begin
        ended_q <= ended_q + 1'b1;
        fed_q   <= '0;
      end else if (beat_fire) begin
        fed_q <= fed_q + beat_n;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      prime_q[started_q[0]] <= start_cmd_i.prime_len;
      len_q[started_q[0]]   <= start_cmd_i.seg_len;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      need_idle_q <= 1'b0;
    end else if (rd_abort) begin
      need_idle_q <= 1'b1;
    end else if (rd_idle) begin
      need_idle_q <= 1'b0;
    end
  end

  a_start_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire |-> 32'(open_n) < IN_FLIGHT);
  a_open_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_n) <= IN_FLIGHT);
  a_bytes_in_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bytes_valid |-> open_n != '0);
  // A beat that does not end the stream carries exactly the port's beat of its kind; the final
  // beat carries at most what is due (fewer on an early end) and a full stream ends with it.
  a_beat_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bytes_valid && !bytes_last |-> beat_n == want_n && !beat_ends);
  a_last_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bytes_valid && bytes_last |-> beat_n <= want_n);
  a_no_beat_past_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bytes_valid && !in_prime |-> rest != '0 || (bytes_last && beat_n == '0));
  a_bytes_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bytes_valid |-> bytes_nbytes <= LCNT_W'(PRIME_BYTES));
  a_bytes_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bytes_valid && !bytes_ready |=> bytes_valid && $stable(
      bytes_data
  ) && $stable(
      bytes_nbytes
  ) && $stable(
      bytes_last
  ));

  a_cmd_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid |-> !need_idle_q);
  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid && !cmd_ready && !rd_abort |=> cmd_valid && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_tag
  ) && $stable(
      cmd_gather
  ) && $stable(
      cmd_gather_cnt
  ) && $stable(
      cmd_skip
  ));
  a_cmd_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid |-> cmd_len != '0);
  a_rsp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid |-> rsp_nbytes <= CNT_W'(DATA_BYTES));

  c_prime_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_fire && in_prime);
  c_seg_after_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && !in_prime && head_prime != '0 && fed_q == head_prime);
  c_second_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_fire && open_n != '0);
  c_early_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_fire && bytes_last && beat_n < rest);
endmodule : amp_seg_feeder_chk
