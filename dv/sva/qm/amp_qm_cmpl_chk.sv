// amp_qm_cmpl_chk: bound checker of the completion engine (amp_qm_cmpl), passive.
// Checks: no push into a full status or request queue and no status or request taken from an
// empty one (record status, MSI requests, MSI status); the record arbiter's grant is one-hot or
// zero; a record stream carries exactly CMPL_BYTES / DATA_BYTES full beats and an MSI stream
// one 4-byte beat, each with dat_last on its final beat only.
module amp_qm_cmpl_chk
  import amp_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned NENT       = DCACHE_ENTRIES,
  localparam int unsigned CMPL_BEATS = CMPL_BYTES / DATA_BYTES,
  localparam int unsigned NB_W       = $clog2(DATA_BYTES + 1)
) (
  input logic            clk_i,
  input logic            rst_ni,
  // Record status queue
  input logic            rec_open_fire,
  input logic            rs_push_ready,
  input logic            rs_fire,
  input logic            rs_valid,
  // MSI request queue
  input logic            msi_wait,
  input logic            mq_push_ready,
  input logic            mq_pop,
  input logic            mq_valid,
  // MSI status queue
  input logic            msi_open_fire,
  input logic            ms_push_ready,
  input logic            ms_fire,
  input logic            ms_valid,
  // Record arbiter
  input logic [NENT-1:0] rec_gnt,
  // Streams
  input logic            cw_dat_fire,
  input logic            cw_dat_last,
  input logic [NB_W-1:0] cw_dat_nbytes,
  input logic            mw_dat_fire,
  input logic            mw_dat_last,
  input logic [NB_W-1:0] mw_dat_nbytes
);
  int unsigned cw_beats_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cw_beats_q <= 0;
    end else if (cw_dat_fire) begin
      cw_beats_q <= cw_dat_last ? 0 : cw_beats_q + 1;
    end
  end

  a_rs_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_open_fire |-> rs_push_ready);
  a_rs_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_fire |-> rs_valid);
  a_mq_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_wait |-> mq_push_ready);
  a_mq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mq_pop |-> mq_valid);
  a_ms_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_open_fire |-> ms_push_ready);
  a_ms_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ms_fire |-> ms_valid);
  a_rec_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_gnt));
  a_cw_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cw_dat_fire |-> (cw_dat_nbytes == NB_W'(DATA_BYTES)) &&
                                   (cw_dat_last == (cw_beats_q == CMPL_BEATS - 1)));
  a_mw_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mw_dat_fire |-> mw_dat_last && (mw_dat_nbytes == NB_W'(4)));
endmodule : amp_qm_cmpl_chk
