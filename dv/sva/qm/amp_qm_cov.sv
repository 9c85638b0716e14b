// amp_qm_cov: functional coverage of the queue manager (amp_qm), passive; no assertions.
// Covergroups: the status and error code of every completion record (taken from the record's
// first beat), and the fields of every job dispatched to a compress or inflate port.
// Cover properties: a record write, an MSI write and a descriptor fetch answered with an
// error, and two queues in the error state at once. Test plan: "Queues, descriptors, records
// and interrupts" and "Compression".
module amp_qm_cov
  import amp_pkg::*;
#(
  parameter  int unsigned NPORT      = 3,
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned DATA_W     = 8 * DATA_BYTES
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  // Descriptor fetch responses
  input logic                              rd_rsp_valid,
  input logic                              rd_rsp_ready,
  input logic                              rd_rsp_err,
  // Completion record stream and its write status
  input logic                              cw_dat_valid,
  input logic                              cw_dat_ready,
  input logic [    DATA_W-1:0]             cw_dat_data,
  input logic                              cw_dat_last,
  input logic                              cw_sts_valid,
  input logic                              cw_sts_ready,
  input logic                              cw_sts_err,
  // MSI write status
  input logic                              mw_sts_valid,
  input logic                              mw_sts_ready,
  input logic                              mw_sts_err,
  // Job ports (0: compress, 1..: inflate lanes)
  input logic [     NPORT-1:0]             job_valid,
  input logic [     NPORT-1:0]             job_ready,
  input logic [     NPORT-1:0][DESC_W-1:0] job_desc,
  // Queue error state
  input logic [MAX_QUEUES-1:0]             qerr
);
  logic      rec_first_q;
  logic      rec_take;
  cmpl_hdr_t rec_hdr;

  assign rec_take = cw_dat_valid && cw_dat_ready;
  assign rec_hdr  = cmpl_hdr_t'(cw_dat_data[31:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_first_q <= 1'b1;
    end else if (rec_take) begin
      rec_first_q <= cw_dat_last;
    end
  end

  covergroup cg_qm_record @(posedge clk_i iff (rst_ni && rec_take && rec_first_q));
    cp_status: coverpoint rec_hdr.status {
      bins ok = {ST_OK};
      bins invalid_desc = {ST_INVALID_DESC};
      bins axi_rd_err = {ST_AXI_RD_ERR};
      bins axi_wr_err = {ST_AXI_WR_ERR};
      bins output_overflow = {ST_OUTPUT_OVERFLOW};
      bins aborted = {ST_ABORTED};
      bins data_err = {ST_DATA_ERR};
    }
    cp_err: coverpoint rec_hdr.err {
      bins none = {ERR_NONE};
      bins bad_opcode = {ERR_BAD_OPCODE};
      bins bad_format = {ERR_BAD_FORMAT};
      bins bad_level = {ERR_BAD_LEVEL};
      bins bad_huff = {ERR_BAD_HUFF};
      bins bad_lanes = {ERR_BAD_LANES};
      bins bad_prime = {ERR_BAD_PRIME};
      bins rsvd_nonzero = {ERR_RSVD_NONZERO};
      bins bad_address = {ERR_BAD_ADDRESS};
      bins bad_gather = {ERR_BAD_GATHER};
      bins axi_slverr = {ERR_AXI_SLVERR};
      bins axi_decerr = {ERR_AXI_DECERR};
      bins output_full = {ERR_OUTPUT_FULL};
      bins bad_block_type = {ERR_BAD_BLOCK_TYPE};
      bins bad_stored_len = {ERR_BAD_STORED_LEN};
      bins bad_litlen_sym = {ERR_BAD_LITLEN_SYM};
      bins bad_dist_sym = {ERR_BAD_DIST_SYM};
      bins dist_too_far = {ERR_DIST_TOO_FAR};
      bins bad_zlib_hdr = {ERR_BAD_ZLIB_HDR};
      bins bad_gzip_hdr = {ERR_BAD_GZIP_HDR};
      bins checksum_mismatch = {ERR_CHECKSUM_MISMATCH};
      bins isize_mismatch = {ERR_ISIZE_MISMATCH};
      bins truncated = {ERR_TRUNCATED};
      bins oversubscribed = {ERR_OVERSUBSCRIBED};
      bins incomplete_code = {ERR_INCOMPLETE_CODE};
      bins bad_code_lengths = {ERR_BAD_CODE_LENGTHS};
      bins gzip_hcrc = {ERR_GZIP_HCRC};
      bins aborted = {ERR_ABORTED};
    }
  endgroup

  // Compress jobs (port 0): format, level, huff and lanes, formats crossed with levels and with
  // huff; inflate jobs (the other ports): format and the stream flags.
  desc_t      cmp_desc;
  desc_ctrl_t cmp_ctrl;
  logic       cmp_take;
  desc_t      inf_desc;
  desc_ctrl_t inf_ctrl;
  logic       inf_take;

  assign cmp_desc = desc_t'(job_desc[0]);
  assign cmp_ctrl = cmp_desc.ctrl;
  assign inf_ctrl = inf_desc.ctrl;
  assign cmp_take = job_valid[0] && job_ready[0];

  always_comb begin
    inf_take = 1'b0;
    inf_desc = '0;
    for (int unsigned p = 1; p < NPORT; p++) begin
      if (job_valid[p] && job_ready[p]) begin
        inf_take = 1'b1;
        inf_desc = desc_t'(job_desc[p]);
      end
    end
  end

  covergroup cg_qm_compress_job @(posedge clk_i iff (rst_ni && cmp_take));
    cp_fmt: coverpoint cmp_ctrl.fmt {
      bins raw = {FMT_RAW}; bins zlib = {FMT_ZLIB}; bins gzip = {FMT_GZIP};
    }
    cp_level: coverpoint cmp_ctrl.level {bins fast = {LVL_FAST}; bins dflt = {LVL_DEFAULT};}
    cp_huff: coverpoint cmp_ctrl.huff {
      bins fixed = {HUFF_FIXED}; bins dynamic = {HUFF_DYNAMIC}; bins auto = {HUFF_AUTO};
    }
    cp_lanes: coverpoint cmp_ctrl.lanes {
      bins auto = {LANES_AUTO}; bins one = {LANES_1}; bins two = {LANES_2}; bins four = {LANES_4};
    }
    cp_gather: coverpoint cmp_ctrl.flag_gather {bins plain = {1'b0}; bins gather = {1'b1};}
    x_fmt_level: cross cp_fmt, cp_level;
    x_fmt_huff: cross cp_fmt, cp_huff;
  endgroup

  covergroup cg_qm_inflate_job @(posedge clk_i iff (rst_ni && inf_take));
    cp_fmt: coverpoint inf_ctrl.fmt {
      bins raw = {FMT_RAW}; bins zlib = {FMT_ZLIB}; bins gzip = {FMT_GZIP};
    }
    cp_stream: coverpoint {
      inf_ctrl.flag_first, inf_ctrl.flag_last
    } {
      bins whole = {2'b11}; bins first = {2'b10}; bins middle = {2'b00}; bins last = {2'b01};
    }
  endgroup

  cg_qm_record       cg_qm_record_i = new();
  cg_qm_compress_job cg_qm_compress_job_i = new();
  cg_qm_inflate_job  cg_qm_inflate_job_i = new();

  c_record_wr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cw_sts_valid && cw_sts_ready && cw_sts_err);
  c_msi_wr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mw_sts_valid && mw_sts_ready && mw_sts_err);
  c_fetch_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid && rd_rsp_ready && rd_rsp_err);
  c_two_queues_in_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(qerr) >= 2);
endmodule : amp_qm_cov
