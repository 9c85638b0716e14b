// amp_ilane_ctx_chk: checker of the inflate lane's context ports (restore read, save write),
// bound into every amp_ilane (passive). Handshakes: context read command and return, write
// open, data and status hold valid and payload until ready. Jobs: a restore read only for a job
// without flag_first, inside the job's 33,280-byte record at ctx_addr, no gather list; a save
// only for a job without flag_last, one stream per job, opened at ctx_addr with a capacity of at
// most the record size, data only inside it, its status only after its close; done only after
// the save's status; a job done with OK and without flag_last has saved; a job done with an
// error other than a write error or ABORTED has not opened a save (a job that ends with an error
// saves nothing); a job done ABORTED with a save opened had its abort line raised (the save had
// begun and ran to its end); a restore abort only while the restore read is unfinished.
module amp_ilane_ctx_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned CTX_BYTES  = 33280
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  // Job and done
  input logic                             job_valid,
  input logic                             job_ready,
  input logic        [         TAG_W-1:0] job_tag,
  input desc_t                            job_desc,
  input logic        [DCACHE_ENTRIES-1:0] job_abort,
  input logic                             done_valid,
  input logic                             done_ready,
  input job_result_t                      done_result,
  // Context read port
  input logic                             cmd_valid,
  input logic                             cmd_ready,
  input logic        [    AXI_ADDR_W-1:0] cmd_addr,
  input logic        [         LEN_W-1:0] cmd_len,
  input logic                             cmd_gather,
  input logic        [         LEN_W-1:0] cmd_skip,
  input logic                             rsp_valid,
  input logic                             rsp_ready,
  input logic        [  DATA_BYTES*8-1:0] rsp_data,
  input logic        [         CNT_W-1:0] rsp_nbytes,
  input logic                             rsp_last,
  input logic                             rsp_err,
  input logic                             rd_abort,
  // Context write port
  input logic                             open_valid,
  input logic                             open_ready,
  input logic        [    AXI_ADDR_W-1:0] open_addr,
  input logic        [         LEN_W-1:0] open_cap,
  input logic                             dat_valid,
  input logic                             dat_ready,
  input logic        [  DATA_BYTES*8-1:0] dat_data,
  input logic        [         CNT_W-1:0] dat_nbytes,
  input logic                             dat_last,
  input logic                             sts_valid,
  input logic                             sts_ready,
  input logic        [         LEN_W-1:0] sts_bytes,
  input logic                             sts_err
);
  logic                  chk_off;
  logic                  job_fire;
  logic                  done_fire;
  logic                  rcmd_fire;
  logic                  rlast_fire;
  logic                  open_fire;
  logic                  dat_fire;
  logic                  sts_fire;
  logic                  busy_q;
  logic                  first_q;
  logic                  dict_q;  // the job names a preset dictionary (history load)
  logic                  last_q;
  logic [     TAG_W-1:0] tag_q;
  logic                  abort_q;  // the job's abort line was high while it was in the lane
  logic [AXI_ADDR_W-1:0] ctx_q;
  logic [AXI_ADDR_W-1:0] dict_lo_q;
  logic [  AXI_ADDR_W:0] dict_hi_q;
  logic [           7:0] rd_open_q;  // restore commands taken and not yet ended by their last
  logic                  open_q;
  logic                  closed_q;
  logic                  sts_q;
  logic [  AXI_ADDR_W:0] rd_lo;
  logic [  AXI_ADDR_W:0] rd_hi;
  logic [  AXI_ADDR_W:0] rec_hi;

  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  assign chk_off    = !rst_ni || ($realtime == 0.0);
  assign job_fire   = job_valid && job_ready;
  assign done_fire  = done_valid && done_ready;
  assign rcmd_fire  = cmd_valid && cmd_ready;
  assign rlast_fire = rsp_valid && rsp_ready && rsp_last;
  assign open_fire  = open_valid && open_ready;
  assign dat_fire   = dat_valid && dat_ready;
  assign sts_fire   = sts_valid && sts_ready;
  assign rd_lo      = {1'b0, cmd_addr} + (AXI_ADDR_W + 1)'(cmd_skip);
  assign rd_hi      = rd_lo + (AXI_ADDR_W + 1)'(cmd_len);
  assign rec_hi     = {1'b0, ctx_q} + (AXI_ADDR_W + 1)'(CTX_BYTES);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      first_q   <= 1'b0;
      dict_q    <= 1'b0;
      dict_lo_q <= '0;
      dict_hi_q <= '0;
      last_q    <= 1'b0;
      tag_q     <= '0;
      abort_q   <= 1'b0;
      ctx_q     <= '0;
      rd_open_q <= '0;
      open_q    <= 1'b0;
      closed_q  <= 1'b0;
      sts_q     <= 1'b0;
    end else begin
      if (job_fire) begin
        busy_q <= 1'b1;
        first_q <= job_desc.ctrl.flag_first;
        dict_q <= job_desc.ctrl.flag_dict;
        dict_lo_q <= job_desc.dict_addr[AXI_ADDR_W-1:0];
        dict_hi_q <= {1'b0, job_desc.dict_addr[AXI_ADDR_W-1:0]} +
                     (AXI_ADDR_W + 1)'(job_desc.dict_len);
        last_q <= job_desc.ctrl.flag_last;
        tag_q <= job_tag;
        abort_q <= 1'b0;
        ctx_q <= job_desc.ctx_addr[AXI_ADDR_W-1:0];
        open_q <= 1'b0;
        closed_q <= 1'b0;
        sts_q <= 1'b0;
      end else begin
        if (done_fire) begin
          busy_q <= 1'b0;
        end
        if (busy_q && !done_valid && job_abort[tag_q]) begin
          abort_q <= 1'b1;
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
      if (rd_abort) begin
        rd_open_q <= '0;
      end else if (rcmd_fire && !rlast_fire) begin
        rd_open_q <= rd_open_q + 8'd1;
      end else if (!rcmd_fire && rlast_fire && rd_open_q != '0) begin
        rd_open_q <= rd_open_q - 8'd1;
      end
    end
  end

  // Handshakes
  a_ctx_cmd_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_addr
  ) && $stable(
      cmd_len
  ) && $stable(
      cmd_gather
  ) && $stable(
      cmd_skip
  ));
  a_ctx_rsp_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rsp_valid && !rsp_ready && !rd_abort |=> rsp_valid && $stable(
      rsp_data
  ) && $stable(
      rsp_nbytes
  ) && $stable(
      rsp_last
  ) && $stable(
      rsp_err
  ));
  a_ctx_open_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    open_valid && !open_ready |=> open_valid && $stable(
      open_addr
  ) && $stable(
      open_cap
  ));
  a_ctx_dat_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_data
  ) && $stable(
      dat_nbytes
  ) && $stable(
      dat_last
  ));
  a_ctx_sts_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    sts_valid && !sts_ready |=> sts_valid && $stable(
      sts_bytes
  ) && $stable(
      sts_err
  ));

  // Restore: continuing jobs only, inside the record, no gather list. History load of a preset
  // dictionary (first jobs with flag_dict only): inside the dictionary, no gather list.
  a_ctx_rd_continuing :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid |-> busy_q && (!first_q || dict_q) && !job_fire);
  a_ctx_rd_in_record :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && !first_q |-> !cmd_gather && rd_lo >= {1'b0, ctx_q} && rd_hi <= rec_hi);
  a_ctx_rd_in_dict :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid && first_q |-> !cmd_gather && rd_lo >= {1'b0, dict_lo_q} && rd_hi <= dict_hi_q);
  a_ctx_abort_open :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rd_abort |-> rd_open_q != '0 || rcmd_fire);

  // Save: jobs without flag_last, one stream at ctx_addr, done after its status
  a_ctx_wr_not_last :
  assert property (@(posedge clk_i) disable iff (chk_off)
    open_valid |-> busy_q && !last_q && !open_q && !job_fire);
  a_ctx_wr_at_record :
  assert property (@(posedge clk_i) disable iff (chk_off)
    open_valid |-> open_addr == ctx_q && 32'(open_cap) <= CTX_BYTES);
  a_ctx_dat_in_stream :
  assert property (@(posedge clk_i) disable iff (chk_off)
    dat_valid |-> open_q && !closed_q && 32'(dat_nbytes) <= DATA_BYTES);
  a_ctx_sts_after_close :
  assert property (@(posedge clk_i) disable iff (chk_off) sts_fire |-> closed_q && !sts_q);
  a_ctx_done_after_save :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> !open_q || sts_q);
  a_ctx_ok_saved :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && done_result.status == ST_OK && !last_q |-> sts_q);
  a_ctx_error_no_save :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && done_result.status != ST_OK && done_result.status != ST_AXI_WR_ERR &&
    done_result.status != ST_ABORTED |-> !open_q);
  // An abort that reaches the lane once its save has begun lets the save run to its end (done
  // after the save's status, above) and the job is reported ABORTED.
  a_ctx_aborted_save_begun :
  assert property (@(posedge clk_i) disable iff (chk_off)
    done_valid && done_result.status == ST_ABORTED && open_q |-> abort_q);
  a_ctx_done_reads_ended :
  assert property (@(posedge clk_i) disable iff (chk_off) done_valid |-> rd_open_q == '0);

  // Covers
  c_ctx_restore :
  cover property (@(posedge clk_i) disable iff (chk_off) rlast_fire && !rsp_err);
  c_ctx_save :
  cover property (@(posedge clk_i) disable iff (chk_off) sts_fire && !sts_err);
  c_ctx_restore_error :
  cover property (@(posedge clk_i) disable iff (chk_off) rsp_valid && rsp_ready && rsp_err);
  c_ctx_aborted_save :
  cover property (@(posedge clk_i) disable iff (chk_off)
    done_fire && done_result.status == ST_ABORTED && sts_q);
endmodule : amp_ilane_ctx_chk
