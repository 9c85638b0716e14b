// amp_enc_chk: checker of the encoder, bound into every amp_enc (passive).
// Ports: seg, tok, cks, wr open, data and status, and done hold valid and payload until ready;
// tok count at most N_TOK, count 0 only with last, a final beat with tokens has eob; wr data
// nbytes 1 .. DATA_BYTES and DATA_BYTES on every beat but the last. Packer: merged beats zero
// above their length, accumulator fill within its register and a whole number of bytes while
// flushing, no beat taken during a flush (except in the cycle it ends). Streams: one open per
// segment command, data only while a stream is open, one status per closed stream, one done per
// status with the segment's tag in order, one checksum beat per segment with its tag.
// Covers: flush with a full final beat, a merged beat longer than an output beat, accumulator
// holding two output beats, status queue full.
module amp_enc_chk
  import amp_pkg::*;
#(
  parameter  int unsigned N_TOK      = 8,
  parameter  int unsigned DATA_BYTES = 32,
  parameter  int unsigned V_W        = 280,
  parameter  int unsigned VLEN_W     = 9,
  localparam int unsigned CNT_W      = $clog2(N_TOK + 1),
  localparam int unsigned OCNT_W     = $clog2(DATA_BYTES + 1),
  localparam int unsigned OUT_W      = DATA_BYTES * 8,
  localparam int unsigned ACC_W      = OUT_W + V_W + 8,
  localparam int unsigned FILL_W     = $clog2(ACC_W + 1)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  // seg
  input logic                         seg_valid,
  input logic                         seg_ready,
  input seg_cmd_t                     seg_cmd,
  // tok
  input logic                         tok_valid,
  input logic                         tok_ready,
  input token_t      [     N_TOK-1:0] tok_tok,
  input logic        [     CNT_W-1:0] tok_count,
  input logic                         tok_eob,
  input logic                         tok_last,
  // cks
  input logic                         cks_valid,
  input logic                         cks_ready,
  input logic        [     TAG_W-1:0] cks_tag,
  input logic        [          31:0] cks_crc32,
  input logic        [          31:0] cks_adler32,
  input logic        [          31:0] cks_isize,
  // wr
  input logic                         open_valid,
  input logic                         open_ready,
  input logic        [AXI_ADDR_W-1:0] open_addr,
  input logic        [     LEN_W-1:0] open_cap,
  input logic        [     TAG_W-1:0] open_tag,
  input logic                         dat_valid,
  input logic                         dat_ready,
  input logic        [     OUT_W-1:0] dat_data,
  input logic        [    OCNT_W-1:0] dat_nbytes,
  input logic                         dat_last,
  input logic                         sts_valid,
  input logic                         sts_ready,
  input logic        [     LEN_W-1:0] sts_bytes,
  input logic                         sts_overflow,
  input logic                         sts_err,
  input logic        [           1:0] sts_resp,
  // done
  input logic                         done_valid,
  input logic                         done_ready,
  input logic        [     TAG_W-1:0] done_tag,
  input job_result_t                  done_result,
  // Packer internals
  input logic                         v_valid,
  input logic        [       V_W-1:0] v_val,
  input logic        [    VLEN_W-1:0] v_len,
  input logic                         v_take,
  input logic        [    FILL_W-1:0] fill,
  input logic                         flush,
  input logic                         flush_end,
  input logic        [           1:0] sq_level
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  localparam int unsigned TAGQ = 8;

  logic seg_fire;
  logic cks_fire;
  logic open_fire;
  logic dat_fire;
  logic sts_fire;
  logic done_fire;

  assign seg_fire  = seg_valid && seg_ready;
  assign cks_fire  = cks_valid && cks_ready;
  assign open_fire = open_valid && open_ready;
  assign dat_fire  = dat_valid && dat_ready;
  assign sts_fire  = sts_valid && sts_ready;
  assign done_fire = done_valid && done_ready;

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  a_seg_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_cmd
  ));
  a_tok_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    tok_valid && !tok_ready |=> tok_valid && $stable(
      tok_tok
  ) && $stable(
      tok_count
  ) && $stable(
      tok_eob
  ) && $stable(
      tok_last
  ));
  a_cks_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cks_valid && !cks_ready |=> cks_valid && $stable(
      cks_tag
  ) && $stable(
      cks_crc32
  ) && $stable(
      cks_adler32
  ) && $stable(
      cks_isize
  ));
  a_open_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    open_valid && !open_ready |=> open_valid && $stable(
      open_addr
  ) && $stable(
      open_cap
  ) && $stable(
      open_tag
  ));
  a_dat_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_data
  ) && $stable(
      dat_nbytes
  ) && $stable(
      dat_last
  ));
  a_sts_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    sts_valid && !sts_ready |=> sts_valid && $stable(
      sts_bytes
  ) && $stable(
      sts_overflow
  ) && $stable(
      sts_err
  ) && $stable(
      sts_resp
  ));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && !done_ready |=> done_valid && $stable(
      done_tag
  ) && $stable(
      done_result
  ));

  // ---------------------------------------------------------------------------------------------
  // Beat formats
  // ---------------------------------------------------------------------------------------------
  a_tok_count :
  assert property (@(posedge clk_i) disable iff (chk_off) tok_valid |-> 32'(tok_count) <= N_TOK);
  a_tok_empty_last :
  assert property (@(posedge clk_i) disable iff (chk_off)
    tok_valid && tok_count == '0 |-> tok_last);
  a_tok_last_eob :
  assert property (@(posedge clk_i) disable iff (chk_off)
    tok_valid && tok_last && tok_count != '0 |-> tok_eob);
  a_dat_nbytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid |-> dat_nbytes != '0 && 32'(dat_nbytes) <= DATA_BYTES);
  a_dat_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid && !dat_last |-> 32'(dat_nbytes) == DATA_BYTES);

  // ---------------------------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------------------------
  a_v_len :
  assert property (@(posedge clk_i) disable iff (chk_off) v_valid |-> 32'(v_len) <= V_W);
  a_v_clean :
  assert property (@(posedge clk_i) disable iff (chk_off) v_valid |-> (v_val >> v_len) == '0);
  a_fill_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(fill) <= OUT_W - 1 + V_W + 7);
  a_flush_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off) flush |-> fill[2:0] == '0);
  a_flush_nonempty :
  assert property (@(posedge clk_i) disable iff (chk_off) flush |-> fill != '0);
  a_take_no_flush :
  assert property (@(posedge clk_i) disable iff (chk_off) v_take |-> !flush || flush_end);
  a_take_room :
  assert property (@(posedge clk_i) disable iff (chk_off) v_take |-> 32'(fill) < 2 * OUT_W);

  // ---------------------------------------------------------------------------------------------
  // Streams, statuses, done and checksums
  // ---------------------------------------------------------------------------------------------
  int unsigned             n_seg_q;
  int unsigned             n_open_q;
  int unsigned             n_close_q;
  int unsigned             n_sts_q;
  int unsigned             n_done_q;
  int unsigned             n_cks_q;
  logic        [TAG_W-1:0] tagq_q    [TAGQ];
  logic        [TAG_W-1:0] cur_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      n_seg_q   <= 0;
      n_open_q  <= 0;
      n_close_q <= 0;
      n_sts_q   <= 0;
      n_done_q  <= 0;
      n_cks_q   <= 0;
    end else begin
      if (seg_fire) begin
        n_seg_q <= n_seg_q + 1;
        tagq_q[n_seg_q&(TAGQ-1)] <= seg_cmd.tag;
        cur_tag_q <= seg_cmd.tag;
      end
      if (open_fire) begin
        n_open_q <= n_open_q + 1;
      end
      if (dat_fire && dat_last) begin
        n_close_q <= n_close_q + 1;
      end
      if (sts_fire) begin
        n_sts_q <= n_sts_q + 1;
      end
      if (done_fire) begin
        n_done_q <= n_done_q + 1;
      end
      if (cks_fire) begin
        n_cks_q <= n_cks_q + 1;
      end
    end
  end

  a_open_per_seg :
  assert property (@(posedge clk_i) disable iff (chk_off)
    n_open_q <= n_seg_q && n_seg_q <= n_open_q + 1);
  a_open_after_close :
  assert property (@(posedge clk_i) disable iff (chk_off) open_fire |-> n_open_q == n_close_q);
  a_dat_in_stream :
  assert property (@(posedge clk_i) disable iff (chk_off) dat_valid |-> n_open_q == n_close_q + 1);
  a_sts_per_stream :
  assert property (@(posedge clk_i) disable iff (chk_off) sts_fire |-> n_sts_q < n_close_q);
  a_done_per_sts :
  assert property (@(posedge clk_i) disable iff (chk_off)
    n_done_q <= n_sts_q && n_sts_q <= n_done_q + 1);
  a_done_tag :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid |-> done_tag == tagq_q[n_done_q&(TAGQ-1)]);
  a_done_fields :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid |-> done_result.bytes_consumed == '0 && done_result.checksum == '0 &&
      done_result.err_bit_offset == '0);
  a_tagq_room :
  assert property (@(posedge clk_i) disable iff (chk_off) n_seg_q - n_done_q <= TAGQ);
  a_cks_per_seg :
  assert property (@(posedge clk_i) disable iff (chk_off) cks_fire |-> n_cks_q + 1 == n_seg_q);
  a_cks_before_next :
  assert property (@(posedge clk_i) disable iff (chk_off) seg_fire |-> n_cks_q == n_seg_q);
  a_cks_tag :
  assert property (@(posedge clk_i) disable iff (chk_off) cks_fire |-> cks_tag == cur_tag_q);
  a_open_tag :
  assert property (@(posedge clk_i) disable iff (chk_off) open_valid |-> open_tag == cur_tag_q);

  // ---------------------------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------------------------
  c_full_final :
  cover property (@(posedge clk_i) disable iff (chk_off)
    dat_fire && dat_last && 32'(dat_nbytes) == DATA_BYTES);
  c_long_beat :
  cover property (@(posedge clk_i) disable iff (chk_off) v_take && 32'(v_len) > OUT_W);
  c_two_beats_held :
  cover property (@(posedge clk_i) disable iff (chk_off) 32'(fill) >= 2 * OUT_W);
  c_statusq_full :
  cover property (@(posedge clk_i) disable iff (chk_off) sq_level == 2'd2);
endmodule : amp_enc_chk
