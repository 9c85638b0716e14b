// amp_ilane_chk: checker of the inflate lane, bound into every amp_ilane (passive).
// Ports: job, done, read command and return, write open, data and status hold valid and payload
// until ready. Jobs: one at a time (no job taken while one is in flight, done only for the job
// in flight with its tag), one read command (a zlib first job with a dictionary: a peek of at
// most two bytes before it, ended first) and one write stream per job, abort only
// while the job's read is unfinished, data only inside the open stream, done only after the
// stream's write status (or with no stream opened). Data path: copy commands with length
// 3 .. 258 and distance 1 .. 32768, literal commands of 1 .. 16 bytes, no push into a full
// command FIFO; a copy beat reads only history that was written (distance at most the bytes
// produced), the history write position follows the byte count until the count saturates at
// 32 KiB, recent-output indexes below the register size; bit buffer count at most 256,
// consumption at most the count and at least its register-only lower bound, a chunk appended
// only when it fits; output beats and write beats at most 16 bytes; checksum packer level at
// most 64 bytes. Commands of the restored history only in the restore, history reads for the
// save only in the save; table fill versus decode: no lookup-table write while the decoder is
// in its symbol loop (the tables of a block are written before its first symbol), and no
// symbol loop while a table build runs.
module amp_ilane_chk
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned RB         = 48,
  localparam int unsigned CMD_DEPTH  = 4,
  localparam int unsigned CMDL_W     = $clog2(CMD_DEPTH + 1)
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  // Job and done
  input logic                                job_valid,
  input logic                                job_ready,
  input logic        [       TAG_W-1:0]      job_tag,
  input desc_t                               job_desc,
  input logic                                done_valid,
  input logic                                done_ready,
  input logic        [       TAG_W-1:0]      done_tag,
  input job_result_t                         done_result,
  // Read port
  input logic                                cmd_valid,
  input logic                                cmd_ready,
  input logic        [  AXI_ADDR_W-1:0]      cmd_addr,
  input logic        [       LEN_W-1:0]      cmd_len,
  input logic        [       TAG_W-1:0]      cmd_tag,
  input logic                                cmd_gather,
  input logic        [            15:0]      cmd_gather_cnt,
  input logic                                rsp_valid,
  input logic                                rsp_ready,
  input logic        [DATA_BYTES*8-1:0]      rsp_data,
  input logic        [       CNT_W-1:0]      rsp_nbytes,
  input logic                                rsp_last,
  input logic                                rsp_err,
  input logic        [             1:0]      rsp_resp,
  input logic                                rd_abort,
  // Write port
  input logic                                open_valid,
  input logic                                open_ready,
  input logic        [  AXI_ADDR_W-1:0]      open_addr,
  input logic        [       LEN_W-1:0]      open_cap,
  input logic        [       TAG_W-1:0]      open_tag,
  input logic                                dat_valid,
  input logic                                dat_ready,
  input logic        [DATA_BYTES*8-1:0]      dat_data,
  input logic        [       CNT_W-1:0]      dat_nbytes,
  input logic                                dat_last,
  input logic                                sts_valid,
  input logic                                sts_ready,
  input logic        [       LEN_W-1:0]      sts_bytes,
  input logic                                sts_overflow,
  input logic                                sts_err,
  input logic        [             1:0]      sts_resp,
  // Command FIFO (decoder -> copy engine)
  input logic                                cmd_push,
  input logic                                cmd_push_ready,
  input cmd_t                                cmd_in,
  input logic        [      CMDL_W-1:0]      cmd_level,
  // Bit reader
  input logic        [      BCNT_W-1:0]      bcnt,
  input logic        [      CONS_W-1:0]      cons,
  input logic        [      CONS_W-1:0]      cons_lb,
  input logic                                ck_append,
  input logic        [        NB_W-1:0]      ck_nbytes,
  // Copy engine
  input logic                                gen_copy,
  input logic        [            15:0]      gen_dist,
  input logic        [            15:0]      wcnt,
  input logic        [            14:0]      wpos,
  input logic                                s2_recent,
  input logic        [        NB_W-1:0]      s2_n,
  input logic        [  LANE_BYTES-1:0][5:0] s2_sel,
  input logic                                beat_valid,
  input logic        [        NB_W-1:0]      beat_n,
  // Output stage
  input logic        [             6:0]      pk_level,
  // Job phases, table build and decoder
  input logic                                in_restore,
  input logic                                in_save,
  input logic                                tbl_we,
  input logic                                bld_idle,
  input logic                                dec_sym
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic                     chk_off;
  logic                     job_fire;
  logic                     done_fire;
  logic                     rcmd_fire;
  logic                     rlast_fire;
  logic                     open_fire;
  logic                     dat_fire;
  logic                     sts_fire;
  logic                     busy_q;
  logic                     rcmd_q;
  logic                     rcmd2_q;  // the second command of a job with a peek was taken
  logic                     peek_job_q;  // zlib first job with a dictionary: peek, then source
  logic                     rlast_q;
  logic                     open_q;
  logic                     closed_q;
  logic                     sts_q;
  logic         [TAG_W-1:0] tag_q;
  copy_fields_t             cf;
  logic                     sel_ok;

  assign chk_off    = !rst_ni || ($realtime == 0.0);
  assign job_fire   = job_valid && job_ready;
  assign done_fire  = done_valid && done_ready;
  assign rcmd_fire  = cmd_valid && cmd_ready;
  assign rlast_fire = rsp_valid && rsp_ready && rsp_last;
  assign open_fire  = open_valid && open_ready;
  assign dat_fire   = dat_valid && dat_ready;
  assign sts_fire   = sts_valid && sts_ready;
  assign cf         = copy_fields_t'(cmd_in.data[$bits(copy_fields_t)-1:0]);

  // Job bookkeeping of the checker
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      rcmd_q   <= 1'b0;
      rcmd2_q  <= 1'b0;
      peek_job_q <= 1'b0;
      rlast_q  <= 1'b0;
      open_q   <= 1'b0;
      closed_q <= 1'b0;
      sts_q    <= 1'b0;
      tag_q    <= '0;
    end else begin
      if (job_fire) begin
        busy_q <= 1'b1;
        rcmd_q <= 1'b0;
        rcmd2_q <= 1'b0;
        peek_job_q <= job_desc.ctrl.flag_first && job_desc.ctrl.flag_dict &&
            (job_desc.ctrl.fmt == FMT_ZLIB);
        rlast_q <= 1'b0;
        open_q <= 1'b0;
        closed_q <= 1'b0;
        sts_q <= 1'b0;
        tag_q <= job_tag;
      end else begin
        if (done_fire) begin
          busy_q <= 1'b0;
        end
        if (rcmd_fire) begin
          rcmd_q <= 1'b1;
        end
        // The source command after a peek: its own last beat is awaited from here on.
        if (rcmd_fire && rcmd_q) begin
          rcmd2_q <= 1'b1;
          rlast_q <= 1'b0;
        end
        if (rlast_fire) begin
          rlast_q <= 1'b1;
        end
        if (open_fire) begin
          open_q <= 1'b1;
        end
        if (dat_fire && dat_last) begin
          closed_q <= 1'b1;
        end
        if (sts_fire) begin
          sts_q <= 1'b1;
        end
      end
    end
  end

  // Recent-output indexes of the bytes of a copy beat assembled from the recent register
  always_comb begin
    sel_ok = 1'b1;
    for (int unsigned i = 0; i < LANE_BYTES; i++) begin
      if ((NB_W'(i) < s2_n) && (32'(s2_sel[i]) >= RB)) begin
        sel_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    job_valid && !job_ready |=> job_valid && $stable(
      job_tag
  ) && $stable(
      job_desc
  ));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && !done_ready |=> done_valid && $stable(
      done_tag
  ) && $stable(
      done_result
  ));
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_tag
  ) && $stable(
      cmd_gather
  ) && $stable(
      cmd_gather_cnt
  ));
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rsp_valid && !rsp_ready && !rd_abort |=> rsp_valid && $stable(
      rsp_data
  ) && $stable(
      rsp_nbytes
  ) && $stable(
      rsp_last
  ) && $stable(
      rsp_err
  ) && $stable(
      rsp_resp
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

  // ---------------------------------------------------------------------------------------------
  // One job at a time, its read, its stream and its done
  // ---------------------------------------------------------------------------------------------
  a_job_one :
  assert property (@(posedge clk_i) disable iff (chk_off) job_fire |-> !busy_q);
  a_done_job :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> busy_q && !job_fire);
  a_done_tag :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> done_tag == tag_q);
  a_done_after_sts :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> !open_q || sts_q);
  a_rcmd_one :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rcmd_fire |-> busy_q && (!rcmd_q || (peek_job_q && !rcmd2_q && rlast_q)));
  a_rcmd_peek_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rcmd_fire && peek_job_q && !rcmd_q |-> cmd_len <= LEN_W'(2));
  a_abort_open_read :
  assert property (@(posedge clk_i) disable iff (chk_off) rd_abort |-> rcmd_q && !rlast_q);
  a_open_one :
  assert property (@(posedge clk_i) disable iff (chk_off) open_fire |-> busy_q && !open_q);
  a_dat_in_stream :
  assert property (@(posedge clk_i) disable iff (chk_off) dat_valid |-> open_q && !closed_q);
  a_sts_after_close :
  assert property (@(posedge clk_i) disable iff (chk_off) sts_fire |-> closed_q && !sts_q);
  a_dat_nbytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid |-> 32'(dat_nbytes) <= LANE_BYTES);

  // ---------------------------------------------------------------------------------------------
  // Decoder commands and the command FIFO
  // ---------------------------------------------------------------------------------------------
  a_cmd_push_room :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_push |-> cmd_push_ready);
  a_cmd_level :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cmd_level) <= CMD_DEPTH);
  a_cmd_kind :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push |-> 32'(cmd_in.kind) <= 32'(CMD_SAVE));
  a_cmd_hist_restore :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_HIST |-> in_restore);
  a_cmd_save_in_save :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_SAVE |-> in_save);
  a_no_decode_in_ctx :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && (cmd_in.kind == CMD_LIT || cmd_in.kind == CMD_COPY) |-> !in_restore && !in_save);

  // ---------------------------------------------------------------------------------------------
  // Table fill versus decode
  // ---------------------------------------------------------------------------------------------
  a_fill_not_in_decode :
  assert property (@(posedge clk_i) disable iff (chk_off) tbl_we |-> !dec_sym);
  a_decode_after_build :
  assert property (@(posedge clk_i) disable iff (chk_off) dec_sym |-> bld_idle);
  a_copy_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_COPY |-> 32'(cf.len) >= MIN_MATCH && 32'(cf.len) <= MAX_MATCH);
  a_copy_dist :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_COPY |-> cf.distance != '0 && 32'(cf.distance) <= MAX_DISTANCE);
  a_lit_n :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_LIT |-> cmd_in.n != '0 && 32'(cmd_in.n) <= LANE_BYTES);

  // ---------------------------------------------------------------------------------------------
  // Bit reader
  // ---------------------------------------------------------------------------------------------
  a_bcnt_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(bcnt) <= BB_W);
  a_cons_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cons) <= 32'(bcnt));
  a_cons_lb :
  assert property (@(posedge clk_i) disable iff (chk_off) cons_lb <= cons);
  a_append_fits :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ck_append |-> 32'(bcnt) - 32'(cons) + 8 * 32'(ck_nbytes) <= BB_W);
  a_chunk_n :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ck_append |-> 32'(ck_nbytes) <= LANE_BYTES);

  // ---------------------------------------------------------------------------------------------
  // Copy engine: history positions and ranges
  // ---------------------------------------------------------------------------------------------
  a_wcnt_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(wcnt) <= IHIST_BYTES);
  a_wpos_tracks :
  assert property (@(posedge clk_i) disable iff (chk_off)
    32'(wcnt) < IHIST_BYTES |-> 32'(wpos) == 32'(wcnt));
  a_copy_in_history :
  assert property (@(posedge clk_i) disable iff (chk_off)
    gen_copy |-> gen_dist != '0 && gen_dist <= wcnt);
  a_recent_index :
  assert property (@(posedge clk_i) disable iff (chk_off) s2_recent |-> sel_ok);
  a_beat_n :
  assert property (@(posedge clk_i) disable iff (chk_off) beat_valid |-> 32'(beat_n) <= LANE_BYTES);
  a_pk_level :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(pk_level) <= 64);

  // Covers
  c_copy_max :
  cover property (@(posedge clk_i) disable iff (chk_off)
    cmd_push && cmd_in.kind == CMD_COPY && 32'(cf.len) == MAX_MATCH);
  c_copy_far :
  cover property (@(posedge clk_i) disable iff (chk_off) gen_copy && 32'(gen_dist) == MAX_DISTANCE);
  c_recent_replicate :
  cover property (@(posedge clk_i) disable iff (chk_off) s2_recent && s2_n == NB_W'(16));
  c_abort :
  cover property (@(posedge clk_i) disable iff (chk_off) rd_abort);
  c_hist :
  cover property (@(posedge clk_i) disable iff (chk_off) cmd_push && cmd_in.kind == CMD_HIST);
  c_save :
  cover property (@(posedge clk_i) disable iff (chk_off) cmd_push && cmd_in.kind == CMD_SAVE);
endmodule : amp_ilane_chk
