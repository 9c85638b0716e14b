// amp_enc_htb_chk: checker of an encoder's table-builder port (amp_htb_if, modport enc) and its
// stored-block source port (amp_rd_if, modport req), bound into every amp_enc (passive).
// Written from the amp_htb_if and amp_rd_if contracts, the encoder page and the table builder
// page ("Table credit"). Builder results: res, tbl and hdr held with a stable payload until
// taken; res, then for BT_DYNAMIC HTB_SYMS tbl beats in symbol order, then hdr beats up to one
// hdr_last. Credit: H counts results taken whose block is not released (the first tok handshake
// after the handshake of a beat with eob and cred: cred marks the beats of a block that
// requested a table, whatever segment the encoder's sequencer is in); H <= 2, a release only
// of a taken result, halves allocated and type-queue entries each at most H (so a block's half
// and entry are given back before its release), res_ready high whenever H <= 1 and the loader
// takes no tbl or hdr beat.
// Source re-reads: the command held until taken; one command per stored block; cmd_len
// 1 .. 65535, cmd_tag, cmd_addr, cmd_gather and cmd_gather_cnt those of the segment command,
// the block within the segment. Responses only for a taken command, every beat but the last
// DATA_BYTES, the bytes of a command add up to cmd_len unless it ends with rsp_err.
// Covers: a stored block's re-read, a dynamic result taken with tbl backpressure, two results
// held.
module amp_enc_htb_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1),
  localparam int unsigned NB_W       = $clog2(HTB_HDR_W + 1),
  localparam int unsigned CMDQ       = 4
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  // Segment command
  input logic                        seg_valid,
  input logic                        seg_ready,
  input seg_cmd_t                    seg_cmd,
  // Builder results
  input logic                        res_valid,
  input logic                        res_ready,
  input logic     [             1:0] res_btype,
  input logic                        tbl_valid,
  input logic                        tbl_ready,
  input logic     [   HTB_IDX_W-1:0] tbl_sym,
  input logic     [MAX_CODE_LEN-1:0] tbl_code,
  input logic     [             3:0] tbl_len,
  input logic                        hdr_valid,
  input logic                        hdr_ready,
  input logic     [   HTB_HDR_W-1:0] hdr_bits,
  input logic     [        NB_W-1:0] hdr_nbits,
  input logic                        hdr_last,
  // Token port
  input logic                        tok_valid,
  input logic                        tok_ready,
  input logic                        tok_eob,
  input logic                        tok_cred,
  // Loader state (amp_enc_tbl): table halves allocated, block-type queue level
  input logic     [             1:0] alloc_cnt,
  input logic     [             1:0] bt_level,
  // Source re-read
  input logic                        cmd_valid,
  input logic                        cmd_ready,
  input logic     [  AXI_ADDR_W-1:0] cmd_addr,
  input logic     [       LEN_W-1:0] cmd_len,
  input logic     [       TAG_W-1:0] cmd_tag,
  input logic                        cmd_gather,
  input logic     [            15:0] cmd_gather_cnt,
  input logic     [       LEN_W-1:0] cmd_skip,
  input logic                        rsp_valid,
  input logic                        rsp_ready,
  input logic     [       CNT_W-1:0] rsp_nbytes,
  input logic                        rsp_last,
  input logic                        rsp_err
);
  // The simulator samples clocked properties once at time 0 on random initial values, before
  // any reset has been applied; nothing is checked then.
  logic chk_off;
  assign chk_off = !rst_ni || ($realtime == 0.0);

  logic res_fire;
  logic tbl_fire;
  logic hdr_fire;
  logic cmd_fire;
  logic rsp_fire;
  assign res_fire = res_valid && res_ready;
  assign tbl_fire = tbl_valid && tbl_ready;
  assign hdr_fire = hdr_valid && hdr_ready;
  assign cmd_fire = cmd_valid && cmd_ready;
  assign rsp_fire = rsp_valid && rsp_ready;

  // ---------------------------------------------------------------------------------------------
  // Builder results
  // ---------------------------------------------------------------------------------------------
  a_res_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    res_valid && !res_ready |=> res_valid && $stable(
      res_btype
  ));
  a_tbl_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    tbl_valid && !tbl_ready |=> tbl_valid && $stable(
      tbl_sym
  ) && $stable(
      tbl_code
  ) && $stable(
      tbl_len
  ));
  a_hdr_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
    hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      hdr_bits
  ) && $stable(
      hdr_nbits
  ) && $stable(
      hdr_last
  ));

  typedef enum logic [1:0] {
    R_IDLE,
    R_TBL,
    R_HDR
  } res_st_e;
  res_st_e st_q;
  logic [HTB_IDX_W-1:0] tbl_cnt_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q <= R_IDLE;
      tbl_cnt_q <= '0;
    end else begin
      unique case (st_q)
        R_IDLE: begin
          if (res_fire && res_btype == BT_DYNAMIC) begin
            st_q <= R_TBL;
            tbl_cnt_q <= '0;
          end
        end
        R_TBL: begin
          if (tbl_fire) begin
            tbl_cnt_q <= tbl_cnt_q + 1'b1;
            if (32'(tbl_cnt_q) == HTB_SYMS - 1) st_q <= R_HDR;
          end
        end
        R_HDR: begin
          if (hdr_fire && hdr_last) st_q <= R_IDLE;
        end
        default: st_q <= R_IDLE;
      endcase
    end
  end

  a_res_order :
  assert property (@(posedge clk_i) disable iff (chk_off) res_valid |-> st_q == R_IDLE);
  a_tbl_order :
  assert property (@(posedge clk_i) disable iff (chk_off)
    tbl_valid |-> st_q == R_TBL && tbl_sym == tbl_cnt_q);
  a_hdr_order :
  assert property (@(posedge clk_i) disable iff (chk_off) hdr_valid |-> st_q == R_HDR);

  // ---------------------------------------------------------------------------------------------
  // Source re-reads
  // ---------------------------------------------------------------------------------------------
  seg_cmd_t seg_q;
  logic seg_seen_q;
  int unsigned stored_q;  // BT_STORED results taken
  int unsigned cmds_q;  // commands taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seg_seen_q <= 1'b0;
      stored_q <= 0;
      cmds_q <= 0;
    end else begin
      if (seg_valid && seg_ready) begin
        seg_q <= seg_cmd;
        seg_seen_q <= 1'b1;
      end
      if (res_fire && res_btype == BT_STORED) stored_q <= stored_q + 1;
      if (cmd_fire) cmds_q <= cmds_q + 1;
    end
  end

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
  ) && $stable(
      cmd_skip
  ));
  a_cmd_stored :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_valid |-> cmds_q < stored_q);
  a_cmd_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid |-> cmd_len != '0 && 32'(cmd_len) <= STORED_MAX);
  a_cmd_segment :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid |-> seg_seen_q && cmd_tag == seg_q.tag &&
      cmd_addr == AXI_ADDR_W'(seg_q.src_addr) && cmd_gather == seg_q.gather &&
      cmd_gather_cnt == seg_q.gather_cnt);
  a_cmd_in_segment :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cmd_valid |-> cmd_skip >= seg_q.seg_start &&
      {1'b0, cmd_skip} + {1'b0, cmd_len} <= {1'b0, seg_q.seg_start} + {1'b0, seg_q.seg_len});

  // Responses: a queue of the lengths of taken commands
  logic [LEN_W-1:0] lenq_q[CMDQ];
  int unsigned lenq_wr_q;
  int unsigned lenq_rd_q;
  logic [LEN_W-1:0] got_q;  // bytes returned for the oldest command
  logic [LEN_W-1:0] got_now;
  assign got_now = got_q + LEN_W'(rsp_nbytes);
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lenq_wr_q <= 0;
      lenq_rd_q <= 0;
      got_q <= '0;
    end else begin
      if (cmd_fire) begin
        lenq_q[lenq_wr_q%CMDQ] <= cmd_len;
        lenq_wr_q <= lenq_wr_q + 1;
      end
      if (rsp_fire) begin
        if (rsp_last) begin
          got_q <= '0;
          lenq_rd_q <= lenq_rd_q + 1;
        end else begin
          got_q <= got_now;
        end
      end
    end
  end

  a_cmdq_bound :
  assert property (@(posedge clk_i) disable iff (chk_off) lenq_wr_q - lenq_rd_q < CMDQ);
  a_rsp_of_cmd :
  assert property (@(posedge clk_i) disable iff (chk_off) rsp_valid |-> lenq_wr_q != lenq_rd_q);
  a_rsp_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rsp_valid && !rsp_last && !rsp_err |-> 32'(rsp_nbytes) == DATA_BYTES);
  a_rsp_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rsp_fire && rsp_last && !rsp_err |-> got_now == lenq_q[lenq_rd_q%CMDQ]);

  // ---------------------------------------------------------------------------------------------
  // Table credit, encoder side
  // ---------------------------------------------------------------------------------------------
  // The release is counted from the token port alone, as the token buffer counts it. The
  // encoder's token skid buffer takes the beats of the lane's next segment (of the same or
  // another job) while its sequencer still ends the previous segment, before it takes the next
  // segment command: a short block can pass the port, eob beat included, before its segment
  // command is taken, so the command stream cannot say which beats hold a credit.
  logic tok_fire;
  assign tok_fire = tok_valid && tok_ready;

  logic rel_pend_q;  // an eob beat with cred was taken; the next beat releases its block
  logic release_now;
  int unsigned h_q;  // results taken whose block is not released
  assign release_now = tok_fire && rel_pend_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_pend_q <= 1'b0;
      h_q        <= 0;
    end else begin
      if (tok_fire) rel_pend_q <= tok_eob && tok_cred;
      h_q <= h_q + 32'(res_fire) - 32'(release_now && h_q != 0);
    end
  end

  a_held_max :
  assert property (@(posedge clk_i) disable iff (chk_off) h_q <= 2);
  a_release_of_result :
  assert property (@(posedge clk_i) disable iff (chk_off) release_now |-> h_q != 0);
  a_alloc_held :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(alloc_cnt) <= h_q);
  a_typeq_held :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(bt_level) <= h_q);
  // A half and a type-queue entry are free while at most one result is held; the loader takes a
  // res beat from the cycle after the last hdr beat of the previous dynamic result.
  a_res_ready_free :
  assert property (@(posedge clk_i) disable iff (chk_off) st_q == R_IDLE && h_q <= 1 |-> res_ready);

  c_two_held :
  cover property (@(posedge clk_i) disable iff (chk_off) h_q == 2);
  c_reread :
  cover property (@(posedge clk_i) disable iff (chk_off) rsp_fire && rsp_last && !rsp_err);
  c_dynamic_stall :
  cover property (@(posedge clk_i) disable iff (chk_off) tbl_valid && !tbl_ready);
endmodule : amp_enc_htb_chk
