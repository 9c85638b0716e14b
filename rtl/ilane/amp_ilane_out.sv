// amp_ilane_out: output stage of the inflate lane. Beats of the copy engine (up to 16 bytes)
// are taken until the capacity: the beat that passes it is cut at the capacity and ends the
// output as an overflow; the end beat ends it with no bytes. Taken bytes enter a 48-byte write
// packer that gives the write DMA port 16-byte beats (the rest, 0 to 15 bytes, with dat_last
// at the end) and a 64-byte packer that gives full 32-byte beats to the checksum engine
// (amp_seg_cks, one context, a beat at most every second cycle: 16 B/cycle), flushed with a
// last beat. fin_o rises when the checksum result is in (14 cycles after the last beat) and the
// stream is closed, and holds with the counts until clr_i. abort_i (job abort) ends the output
// at once: no further beat is taken (they are dropped), the bytes already in the write packer
// are written and the stream is closed.
// Handshakes: beat valid/ready in (taken when both packers have room), write port data
// valid/ready out, checksum beats by request/grant.
module amp_ilane_out
  import amp_pkg::*;
  import amp_ilane_pkg::*;
#(
  parameter  int unsigned DATA_BYTES = 32,
  localparam int unsigned CNT_W      = $clog2(DATA_BYTES + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     clr_i,
  // Job
  input  logic                     start_i,
  input  logic  [       LEN_W-1:0] cap_i,
  input  logic                     open_done_i,
  input  logic                     abort_i,
  // Beats from the copy engine
  input  logic                     beat_valid_i,
  output logic                     beat_ready_o,
  input  beat_t                    beat_i,
  // Write port data
  output logic                     dat_valid_o,
  input  logic                     dat_ready_i,
  output logic  [DATA_BYTES*8-1:0] dat_data_o,
  output logic  [       CNT_W-1:0] dat_nbytes_o,
  output logic                     dat_last_o,
  output logic  [             7:0] evt_bytes_o,
  // End of the output
  output logic                     fin_o,
  output logic                     ovf_o,
  output logic                     derr_o,
  output logic  [       LEN_W-1:0] produced_o,
  output logic  [            31:0] crc_o,
  output logic  [            31:0] adler_o
);
  localparam int unsigned CKS_BYTES = 32;
  localparam int unsigned PK_BYTES = 64;
  localparam int unsigned PKL_W = 7;
  localparam int unsigned OP_BYTES = 3 * LANE_BYTES;  // write packer
  localparam int unsigned OPL_W = 6;

  typedef enum logic [1:0] {
    O_RUN,
    O_FLUSH,
    O_CKS,
    O_FIN
  } out_state_e;

  out_state_e                     state_q;
  logic       [   LEN_W-1:0]      rem_q;
  logic       [   LEN_W-1:0]      prod_q;
  logic                           ovf_q;
  logic                           derr_q;
  logic                           cut;
  logic       [    NB_W-1:0]      n_out;
  logic                           take;
  logic                           pk_room;
  logic       [PK_BYTES-1:0][7:0] pk_q;
  logic       [   PKL_W-1:0]      lvl_q;
  logic       [   PKL_W-1:0]      out_n;
  logic       [   PKL_W-1:0]      base;
  logic       [    NB_W-1:0]      push_n;
  logic                           op_room;
  logic                           op_full;
  logic       [OP_BYTES-1:0][7:0] op_q;
  logic       [   OPL_W-1:0]      op_lvl_q;
  logic       [   OPL_W-1:0]      op_n;
  logic       [   OPL_W-1:0]      op_base;
  logic       [   OPL_W-1:0]      op_push;
  logic                           op_pop;
  logic                           closed_q;
  logic                           cks_req;
  logic                           cks_gnt;
  logic                           cks_last;
  logic       [         5:0]      cks_nbytes;
  logic                           res_valid;
  logic       [        31:0]      res_crc;
  logic       [        31:0]      res_adler;
  logic       [        31:0]      res_isize;
  logic                           res_lane;
  logic       [        31:0]      crc_q;
  logic       [        31:0]      adler_q;

  // -------------------------------------------------------------------------------------------
  // Write port: capacity cut
  // -------------------------------------------------------------------------------------------
  assign cut = ~beat_i.is_end & (rem_q < LEN_W'(beat_i.n));
  assign n_out = cut ? NB_W'(rem_q) : beat_i.n;
  assign pk_room = (lvl_q <= PKL_W'(PK_BYTES - LANE_BYTES));
  assign op_room = (op_lvl_q <= OPL_W'(OP_BYTES - LANE_BYTES));
  assign take = beat_valid_i & pk_room & op_room & (state_q == O_RUN) & ~abort_i;
  assign beat_ready_o = take | (beat_valid_i & ((state_q != O_RUN) | abort_i));

  // Write packer: a 16-byte beat when 16 bytes are in, the rest (0 to 15 bytes) with dat_last
  // once the output has ended.
  assign op_full = (op_lvl_q >= OPL_W'(LANE_BYTES));
  assign dat_valid_o = open_done_i & ~closed_q & (op_full | (state_q != O_RUN));
  assign op_n = op_full ? OPL_W'(LANE_BYTES) : op_lvl_q;
  assign dat_data_o = (DATA_BYTES * 8)'(op_q[LANE_BYTES-1:0]);
  assign dat_nbytes_o = CNT_W'(op_n);
  // A full beat never carries dat_last (so a beat presented before the end stays the same); the
  // last beat has fewer than 16 bytes.
  assign dat_last_o = (state_q != O_RUN) & ~op_full;
  assign op_pop = dat_valid_o & dat_ready_i;
  assign evt_bytes_o = op_pop ? 8'(op_n) : 8'h00;
  assign op_base = op_lvl_q - (op_pop ? op_n : '0);
  assign op_push = take ? OPL_W'(n_out) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      op_lvl_q <= '0;
      closed_q <= 1'b0;
    end else begin
      op_lvl_q <= op_base + op_push;
      if (op_pop && dat_last_o) begin
        closed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < OP_BYTES; j++) begin
      logic [OPL_W-1:0] idx;
      idx = OPL_W'(j) - op_base;
      if (OPL_W'(j) < op_base) begin
        // A kept byte after a 16-byte pop sits at j + 16 (op_base <= 32 then).
        op_q[j] <= op_pop ? op_q[(j+LANE_BYTES<OP_BYTES)?j+LANE_BYTES : j] : op_q[j];
      end else if (idx < op_push) begin
        op_q[j] <= beat_i.data[8*idx[3:0]+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      state_q <= O_RUN;
      ovf_q   <= 1'b0;
      derr_q  <= 1'b0;
    end else begin
      case (state_q)
        O_RUN: begin
          if (abort_i) begin
            state_q <= O_FLUSH;
          end else if (take && (beat_i.is_end || cut)) begin
            state_q <= O_FLUSH;
            ovf_q   <= cut;
            derr_q  <= beat_i.dist_err;
          end
        end
        O_FLUSH: begin
          if (cks_gnt && cks_last) begin
            state_q <= O_CKS;
          end
        end
        O_CKS: begin
          if (res_valid) begin
            state_q <= O_FIN;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q  <= cap_i;
      prod_q <= '0;
    end else if (take) begin
      rem_q  <= rem_q - LEN_W'(n_out);
      prod_q <= prod_q + LEN_W'(n_out);
    end
    if (res_valid) begin
      crc_q   <= res_crc;
      adler_q <= res_adler;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Packer for the checksum engine
  // -------------------------------------------------------------------------------------------
  assign cks_last = (state_q == O_FLUSH) & (lvl_q <= PKL_W'(CKS_BYTES));
  assign cks_req = (state_q == O_FLUSH) | (lvl_q >= PKL_W'(CKS_BYTES));
  assign cks_nbytes = cks_last ? 6'(lvl_q) : 6'(CKS_BYTES);
  assign out_n = cks_gnt ? PKL_W'(cks_nbytes) : '0;
  assign base = lvl_q - out_n;
  assign push_n = take ? n_out : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      lvl_q <= '0;
    end else begin
      lvl_q <= base + PKL_W'(push_n);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < PK_BYTES; j++) begin
      logic [PKL_W-1:0] idx;
      idx = PKL_W'(j) - base;
      if (PKL_W'(j) < base) begin
        // A kept byte below base after a 32-byte pop sits at j + 32 < PK_BYTES (base <= 32).
        pk_q[j] <= (out_n != '0) ? pk_q[(j+CKS_BYTES<PK_BYTES)?j+CKS_BYTES : j] : pk_q[j];
      end else if (idx < PKL_W'(push_n)) begin
        pk_q[j] <= beat_i.data[8*idx[3:0]+:8];
      end
    end
  end

  amp_seg_cks #(
    .NUM_CLANES(1),
    .DATA_BYTES(CKS_BYTES)
  ) u_cks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_req_i   (cks_req),
    .beat_gnt_o   (cks_gnt),
    .beat_data_i  (pk_q[CKS_BYTES-1:0]),
    .beat_nbytes_i(cks_nbytes),
    .beat_last_i  (cks_last),
    .res_valid_o  (res_valid),
    .res_lane_o   (res_lane),
    .res_crc32_o  (res_crc),
    .res_adler32_o(res_adler),
    .res_isize_o  (res_isize)
  );

  assign fin_o      = (state_q == O_FIN) & closed_q;
  assign ovf_o      = ovf_q;
  assign derr_o     = derr_q;
  assign produced_o = prod_q;
  assign crc_o      = crc_q;
  assign adler_o    = adler_q;
endmodule : amp_ilane_out
