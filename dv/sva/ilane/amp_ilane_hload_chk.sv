// amp_ilane_hload_chk: checker of the inflate lane's history load (preset dictionary), bound
// into every amp_ilane (passive). A context read of a first job is the load: only with
// flag_dict and fmt raw or zlib, one command per job, of dict_len bytes at dict_addr, no
// gather list, issued in LOAD. The decoder starts only after the load has ended (its history
// commands precede the decoder's in the FIFO), the decoder and the context unit never push in
// the same cycle, and only history commands are pushed in LOAD. The Adler-32 result holds
// while done. Covers: a load of 32768 bytes, a load ended by a read error, a zlib job with a
// dictionary and FDICT clear (no load).
module amp_ilane_hload_chk
  import amp_pkg::*;
  import amp_ilane_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  // Job
  input logic                   job_fire,
  input desc_t                  job_desc,
  input logic                   in_load,     // lane state LOAD
  input logic                   dec_start,   // decoder start pulse
  // Context read port
  input logic                   cmd_valid,
  input logic                   cmd_ready,
  input logic  [AXI_ADDR_W-1:0] cmd_addr,
  input logic  [     LEN_W-1:0] cmd_len,
  input logic                   cmd_gather,
  // Command FIFO pushes
  input logic                   dec_push,
  input logic                   ctx_push,
  input cmd_t                   ctx_cmd,
  // History load
  input logic                   ld_start,
  input logic                   ld_done,
  input logic                   ld_err,
  input logic                   ad_done,
  input logic  [          31:0] ad_adler
);
  logic                  chk_off;
  logic                  first_q;
  logic                  dict_q;
  logic [           1:0] fmt_q;
  logic [AXI_ADDR_W-1:0] daddr_q;
  logic [          15:0] dlen_q;
  logic                  rd_seen_q;  // a context read command of this first job was taken
  logic                  ld_open_q;  // a load started and not yet done

  assign chk_off = !rst_ni || ($realtime == 0.0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q   <= 1'b0;
      dict_q    <= 1'b0;
      fmt_q     <= '0;
      daddr_q   <= '0;
      dlen_q    <= '0;
      rd_seen_q <= 1'b0;
      ld_open_q <= 1'b0;
    end else begin
      if (job_fire) begin
        first_q   <= job_desc.ctrl.flag_first;
        dict_q    <= job_desc.ctrl.flag_dict;
        fmt_q     <= job_desc.ctrl.fmt;
        daddr_q   <= job_desc.dict_addr[AXI_ADDR_W-1:0];
        dlen_q    <= job_desc.dict_len;
        rd_seen_q <= 1'b0;
      end else if (cmd_valid && cmd_ready) begin
        rd_seen_q <= 1'b1;
      end
      if (ld_start) begin
        ld_open_q <= 1'b1;
      end else if (ld_done) begin
        ld_open_q <= 1'b0;
      end
    end
  end

  // The load's read: first jobs with a dictionary only, once, at the dictionary
  a_hload_rd_dict :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && first_q |-> dict_q && (fmt_q != FMT_GZIP) && in_load && !rd_seen_q);
  a_hload_rd_at_dict :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && first_q |-> (cmd_addr == daddr_q) && (cmd_len == LEN_W'(dlen_q)) && !cmd_gather);
  a_hload_start_in_load :
  assert property (@(posedge clk_i) disable iff (chk_off) ld_start |-> in_load && !ld_open_q);

  // Ordering: no decoder start while a load is open; one pusher per cycle; history only
  a_hload_start_after_load :
  assert property (@(posedge clk_i) disable iff (chk_off) dec_start |-> !ld_open_q);
  a_hload_one_pusher :
  assert property (@(posedge clk_i) disable iff (chk_off) !(dec_push && ctx_push));
  a_hload_hist_only :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ctx_push && in_load |-> ctx_cmd.kind == CMD_HIST);
  a_hload_no_dec_push :
  assert property (@(posedge clk_i) disable iff (chk_off) in_load |-> !dec_push);

  // The Adler-32 result holds until the next load
  a_hload_adler_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ad_done && !ld_start |=> ad_done && $stable(
      ad_adler
  ));

  c_hload_full :
  cover property (@(posedge clk_i) disable iff (chk_off) ld_start && (dlen_q == 16'(IHIST_BYTES)));
  c_hload_rd_err :
  cover property (@(posedge clk_i) disable iff (chk_off) ld_done && ld_err);
  c_hload_skip :
  cover property (@(posedge clk_i) disable iff (chk_off)
    in_load && dict_q && (fmt_q == FMT_ZLIB) ##1 dec_start && !rd_seen_q);
endmodule : amp_ilane_hload_chk
