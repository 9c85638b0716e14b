// amp_qm_regs: queue-block registers and per-queue state of the queue manager.
// Serves amp_csr_if (one request at a time; response 2 cycles after the request for flop
// registers, 4 for the RAM-held ring base and MSI registers, which use read-modify-write).
// Keeps ring size, tail, head, fetch pointer, control, error, outstanding-fetch count and the
// error-recovery flags of every queue in flops and gives the fetch pipeline the vector of
// eligible queues, a combinational snapshot of one queue and the ring base (RAM, read in fetch
// stage B, data in stage C). The ring-base RAM read port is shared: a register access waiting
// for it raises rb_hold_o, which stops fetch grants, and takes the port when stage B is empty.
// The MSI RAM read port is shared with the MSI engine; the register access has priority
// (msi_gnt_o low) and the RAM data returns the cycle after a granted read.
// QCTRL also holds the QoS class and weight (to the arbiters), DRAIN and ABORT: both stop the
// queue's fetch; an abort ends, clearing ABORT and ENABLE, once the queue has had no job in the
// cache and no fetch in flight for two cycles (a descriptor whose fetch has just ended enters
// the cache one cycle later). A RAM word never written since reset reads as 0.
module amp_qm_regs
  import amp_pkg::*;
#(
  parameter  int unsigned NUM_QUEUES = 64,
  localparam int unsigned QIDX_W     = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
  localparam int unsigned PTR_W      = RING_LOG2_MAX,
  localparam int unsigned RB_W       = AXI_ADDR_W - 6
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  // Register window
         amp_csr_if.target                                      csr,
  // Global fetch enable (CONTROL.ENABLE)
  input  logic                                                  enable_i,
  // Queues that may fetch, their QoS class and weight, queues being aborted
  output logic             [NUM_QUEUES-1:0]                     elig_o,
  output logic             [NUM_QUEUES-1:0]                     class_o,
  output logic             [NUM_QUEUES-1:0][QCTRL_WEIGHT_W-1:0] weight_o,
  output logic             [NUM_QUEUES-1:0]                     abort_o,
  // Fetch stage B: snapshot of queue snap_q_i and ring-base read (data next cycle)
  input  logic             [    QIDX_W-1:0]                     snap_q_i,
  output logic             [     PTR_W-1:0]                     snap_mask_o,
  output logic             [     PTR_W-1:0]                     snap_tail_o,
  output logic             [     PTR_W-1:0]                     snap_fptr_o,
  input  logic                                                  rb_re_i,
  output logic             [      RB_W-1:0]                     rb_base_o,
  output logic                                                  rb_hold_o,
  input  logic             [NUM_QUEUES-1:0]                     fetch_hold_i,
  // Fetch stage C: fetch issued
  input  logic                                                  issue_i,
  input  logic             [    QIDX_W-1:0]                     issue_q_i,
  input  logic             [           2:0]                     issue_n_i,
  // Fetch return: command ended, error beat with the first index not received
  input  logic                                                  fret_i,
  input  logic             [    QIDX_W-1:0]                     fret_q_i,
  input  logic                                                  ferr_i,
  input  logic             [    QIDX_W-1:0]                     ferr_q_i,
  input  logic             [           1:0]                     ferr_resp_i,
  input  logic             [     PTR_W-1:0]                     ferr_idx_i,
  // Allocation: descriptors of queue drop_q_i are dropped while drop_o
  input  logic             [    QIDX_W-1:0]                     drop_q_i,
  output logic                                                  drop_o,
  // Cache occupancy per queue
  input  logic             [NUM_QUEUES-1:0]                     q_busy_i,
  // Completion: record or MSI write error, QHEAD advance, MSI enables and MSI RAM read
  input  logic                                                  cerr_i,
  input  logic             [    QIDX_W-1:0]                     cerr_q_i,
  input  qerr_e                                                 cerr_cause_i,
  input  logic                                                  adv_i,
  input  logic             [    QIDX_W-1:0]                     adv_q_i,
  input  logic             [     PTR_W-1:0]                     adv_idx_i,
  output logic             [NUM_QUEUES-1:0]                     msien_o,
  input  logic                                                  msi_re_i,
  input  logic             [    QIDX_W-1:0]                     msi_q_i,
  output logic                                                  msi_gnt_o,
  output logic             [AXI_ADDR_W-1:0]                     msi_addr_o,
  output logic             [          31:0]                     msi_data_o,
  // Queue error status
  output logic                                                  qerr_evt_o,
  output logic             [MAX_QUEUES-1:0]                     qerr_o
);
  // Parameter checks at elaboration
  if (NUM_QUEUES < 1 || NUM_QUEUES > MAX_QUEUES) begin : g_check_queues
    $error("amp_qm_regs: NUM_QUEUES must be 1 to 64");
  end

  localparam int unsigned FOUT_W = $clog2(DCACHE_ENTRIES + 1);
  localparam int unsigned RAM_DEPTH = (NUM_QUEUES > 1) ? NUM_QUEUES : 2;
  localparam int unsigned MSI_LO_W = 30;  // MSI address bits 31:2
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;  // address bits 47:32
  localparam int unsigned MSI_W = MSI_LO_W + ADDR_HI_W + 32;
  localparam int unsigned RB_LO_W = 26;  // ring base bits 31:6

  // Word index (addr[5:2]) of the queue-block registers
  typedef enum logic [3:0] {
    QW_RING_BASE_LO = 4'(QREG_RING_BASE_LO >> 2),
    QW_RING_BASE_HI = 4'(QREG_RING_BASE_HI >> 2),
    QW_RING_SIZE    = 4'(QREG_RING_SIZE >> 2),
    QW_TAIL         = 4'(QREG_TAIL >> 2),
    QW_HEAD         = 4'(QREG_HEAD >> 2),
    QW_CTRL         = 4'(QREG_CTRL >> 2),
    QW_STATUS       = 4'(QREG_STATUS >> 2),
    QW_MSI_ADDR_LO  = 4'(QREG_MSI_ADDR_LO >> 2),
    QW_MSI_ADDR_HI  = 4'(QREG_MSI_ADDR_HI >> 2),
    QW_MSI_DATA     = 4'(QREG_MSI_DATA >> 2)
  } qword_e;

  typedef enum logic [2:0] {
    CSR_IDLE,      // accept a request
    CSR_EXEC,      // decode; flop registers are accessed here
    CSR_RAM_RD,    // read the RAM word of the queue
    CSR_RAM_DATA,  // RAM data: return the field, or merge and write back
    CSR_RESP       // response pulse
  } csr_state_e;

  // ---------------------------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------------------------
  logic [3:0] size_q[NUM_QUEUES];
  logic [15:0] tail_q[NUM_QUEUES];
  logic [PTR_W-1:0] head_q[NUM_QUEUES];
  logic [PTR_W-1:0] fptr_q[NUM_QUEUES];
  logic [FOUT_W-1:0] fout_q[NUM_QUEUES];
  logic qen_q[NUM_QUEUES];
  logic msien_q[NUM_QUEUES];
  logic cls_q[NUM_QUEUES];
  logic [QCTRL_WEIGHT_W-1:0] weight_q[NUM_QUEUES];
  logic drain_q[NUM_QUEUES];
  logic abort_q[NUM_QUEUES];
  logic quiet_q[NUM_QUEUES];
  logic err_q[NUM_QUEUES];
  qerr_e cause_q[NUM_QUEUES];
  logic fdisc_q[NUM_QUEUES];
  logic cflush_q[NUM_QUEUES];
  logic rb_written_q[NUM_QUEUES];
  logic msi_written_q[NUM_QUEUES];

  logic [3:0] size_d[NUM_QUEUES];
  logic [15:0] tail_d[NUM_QUEUES];
  logic [PTR_W-1:0] head_d[NUM_QUEUES];
  logic [PTR_W-1:0] fptr_d[NUM_QUEUES];
  logic [FOUT_W-1:0] fout_d[NUM_QUEUES];
  logic qen_d[NUM_QUEUES];
  logic msien_d[NUM_QUEUES];
  logic cls_d[NUM_QUEUES];
  logic [QCTRL_WEIGHT_W-1:0] weight_d[NUM_QUEUES];
  logic drain_d[NUM_QUEUES];
  logic abort_d[NUM_QUEUES];
  logic err_d[NUM_QUEUES];
  qerr_e cause_d[NUM_QUEUES];
  logic fdisc_d[NUM_QUEUES];
  logic cflush_d[NUM_QUEUES];
  logic rb_written_d[NUM_QUEUES];
  logic msi_written_d[NUM_QUEUES];

  logic [PTR_W-1:0] mask[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] in_flight;
  logic [NUM_QUEUES-1:0] quiet;  // no job in the cache, no fetch, for two cycles
  logic [NUM_QUEUES-1:0] abort_end;
  logic [NUM_QUEUES-1:0] err_enter;
  logic [NUM_QUEUES-1:0] err_vec;

  // Register access state
  csr_state_e csr_state_q;
  csr_state_e csr_state_d;
  logic rq_we_q;
  logic [CSR_ADDR_W-1:0] rq_addr_q;
  logic [CSR_DATA_W-1:0] rq_wdata_q;
  logic [CSR_STRB_W-1:0] rq_wstrb_q;
  logic rsp_valid_q;
  logic [CSR_DATA_W-1:0] rsp_rdata_q;
  logic rsp_err_q;
  logic rsp_load;
  logic [CSR_DATA_W-1:0] rsp_rdata_d;
  logic rsp_err_d;
  logic rq_accept;
  logic [QIDX_W-1:0] rq_q;
  qword_e rq_word;
  logic rq_mapped;
  logic rq_bad;
  logic rq_ram;
  logic rq_ring;
  logic rq_size_bad;
  logic csr_wr_size;
  logic csr_wr_tail;
  logic csr_wr_ctrl;
  logic csr_wr_w1c;
  logic csr_rb_re;
  logic csr_rb_we;
  logic csr_msi_re;
  logic csr_msi_we;
  logic [CSR_DATA_W-1:0] flop_rdata;
  logic [CSR_DATA_W-1:0] ram_rdata;

  // RAMs
  logic [RB_W-1:0] rb_rdata;
  logic [RB_W-1:0] rb_word;
  logic [RB_W-1:0] rb_wdata;
  logic [QIDX_W-1:0] rb_raddr;
  logic rb_ren;
  logic rb_vld_q;
  logic [MSI_W-1:0] msi_rdata;
  logic [MSI_W-1:0] msi_word;
  logic [MSI_W-1:0] msi_wdata;
  logic [QIDX_W-1:0] msi_raddr;
  logic msi_ren;
  logic msi_vld_q;

  // Event decodes
  logic ferr_take;
  logic [2:0] ferr_cause;

  // ---------------------------------------------------------------------------------------------
  // Derived per-queue values
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      mask[q] = PTR_W'((32'd1 << size_q[q]) - 32'd1);
      elig_o[q] = enable_i & qen_q[q] & (size_q[q] != '0) & ~err_q[q] & ~fdisc_q[q] &
                  ~cflush_q[q] & ~drain_q[q] & ~abort_q[q] &
                  ((tail_q[q][PTR_W-1:0] & mask[q]) != fptr_q[q]);
      in_flight[q] = q_busy_i[q] | (fout_q[q] != '0) | fdisc_q[q] | cflush_q[q];
      quiet[q] = ~in_flight[q] & quiet_q[q];
      abort_end[q] = abort_q[q] & quiet[q];
    end
  end

  // Kept apart from the block above: msien_o feeds the completion engine, whose retire
  // decision reaches q_busy_i, so one block holding both would read as a combinational loop.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_qflags
    assign msien_o[q]  = msien_q[q];
    assign class_o[q]  = cls_q[q];
    assign weight_o[q] = weight_q[q];
    assign abort_o[q]  = abort_q[q];
    assign err_vec[q]  = err_q[q];
  end

  assign qerr_o = MAX_QUEUES'(err_vec);

  assign snap_mask_o = mask[snap_q_i];
  assign snap_tail_o = tail_q[snap_q_i][PTR_W-1:0] & mask[snap_q_i];
  assign snap_fptr_o = fptr_q[snap_q_i];
  assign drop_o = fdisc_q[drop_q_i] | cflush_q[drop_q_i];

  // A fetch error of a queue that is already discarding or flushing belongs to a fetch that is
  // being thrown away: it is not an error of its own and must not move the fetch pointer.
  assign ferr_take = ferr_i & ~fdisc_q[ferr_q_i] & ~cflush_q[ferr_q_i];
  assign ferr_cause = (ferr_resp_i == AXI_RESP_DECERR) ? QERR_FETCH_DEC : QERR_FETCH_SLV;

  // ---------------------------------------------------------------------------------------------
  // Per-queue next state: pointers
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      fptr_d[q] = fptr_q[q];
      if (csr_wr_size && rq_q == QIDX_W'(q)) begin
        fptr_d[q] = '0;
      end else if (ferr_take && ferr_q_i == QIDX_W'(q)) begin
        // Set back to the first descriptor not received; wins over a fetch issued this cycle,
        // which is discarded when it returns.
        fptr_d[q] = ferr_idx_i & mask[q];
      end else if (issue_i && issue_q_i == QIDX_W'(q)) begin
        fptr_d[q] = (fptr_q[q] + PTR_W'(issue_n_i)) & mask[q];
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      tail_d[q] = tail_q[q];
      head_d[q] = head_q[q];
      size_d[q] = size_q[q];
      if (csr_wr_size && rq_q == QIDX_W'(q)) begin
        tail_d[q] = '0;
        head_d[q] = '0;
        size_d[q] = rq_wdata_q[3:0];
      end else begin
        if (csr_wr_tail && rq_q == QIDX_W'(q)) begin
          tail_d[q] = rq_wdata_q[15:0];
        end
        if (adv_i && adv_q_i == QIDX_W'(q)) begin
          head_d[q] = (adv_idx_i + 1'b1) & mask[q];
        end
      end
    end
  end

  // Outstanding fetches: +1 at issue (stage C), -1 when the command's return ends.
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      fout_d[q] = fout_q[q];
      if ((issue_i && issue_q_i == QIDX_W'(q)) && !(fret_i && fret_q_i == QIDX_W'(q))) begin
        fout_d[q] = fout_q[q] + 1'b1;
      end else if (!(issue_i && issue_q_i == QIDX_W'(q)) && (fret_i && fret_q_i == QIDX_W'(q)))
      begin
        fout_d[q] = fout_q[q] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-queue next state: control, error and recovery flags
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      qen_d[q]    = qen_q[q];
      msien_d[q]  = msien_q[q];
      cls_d[q]    = cls_q[q];
      weight_d[q] = weight_q[q];
      drain_d[q]  = drain_q[q];
      abort_d[q]  = abort_q[q];
      if (csr_wr_ctrl && rq_q == QIDX_W'(q)) begin
        qen_d[q]    = rq_wdata_q[QCTRL_ENABLE];
        msien_d[q]  = rq_wdata_q[QCTRL_MSI_ENABLE];
        cls_d[q]    = rq_wdata_q[QCTRL_CLASS];
        weight_d[q] = rq_wdata_q[QCTRL_WEIGHT_LO+:QCTRL_WEIGHT_W];
        drain_d[q]  = rq_wdata_q[QCTRL_DRAIN];
        // A write of ABORT = 0 does not stop an abort in progress.
        abort_d[q]  = abort_q[q] | rq_wdata_q[QCTRL_ABORT];
      end
      // The end of an abort wins over a write in the same cycle.
      if (abort_end[q]) begin
        qen_d[q]   = 1'b0;
        abort_d[q] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      logic  set_f;
      logic  set_c;
      logic  w1c;
      qerr_e new_cause;
      set_f = ferr_take && ferr_q_i == QIDX_W'(q);
      set_c = cerr_i && cerr_q_i == QIDX_W'(q);
      w1c = csr_wr_w1c && rq_q == QIDX_W'(q);
      new_cause = set_f ? qerr_e'(ferr_cause) : cerr_cause_i;
      // An error in the same cycle as the clearing write wins.
      err_enter[q] = (set_f | set_c) & (~err_q[q] | w1c);
      err_d[q] = set_f | set_c | (err_q[q] & ~w1c);
      cause_d[q] = cause_q[q];
      if (err_enter[q]) begin
        cause_d[q] = new_cause;
      end else if (w1c) begin
        cause_d[q] = QERR_NONE;
      end
      // The flags clear one cycle after their condition ends, so a descriptor presented for
      // allocation in the cycle after the last return of a discarded fetch is still dropped.
      fdisc_d[q]  = set_f | (fdisc_q[q] & (fout_q[q] != '0));
      cflush_d[q] = set_c | (cflush_q[q] & ((fout_q[q] != '0) | q_busy_i[q]));
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      rb_written_d[q]  = rb_written_q[q] | (csr_rb_we && rq_q == QIDX_W'(q));
      msi_written_d[q] = msi_written_q[q] | (csr_msi_we && rq_q == QIDX_W'(q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        size_q[q] <= '0;
        tail_q[q] <= '0;
        head_q[q] <= '0;
        fptr_q[q] <= '0;
        fout_q[q] <= '0;
        qen_q[q] <= 1'b0;
        msien_q[q] <= 1'b0;
        cls_q[q] <= 1'b0;
        weight_q[q] <= '0;
        drain_q[q] <= 1'b0;
        abort_q[q] <= 1'b0;
        quiet_q[q] <= 1'b0;
        err_q[q] <= 1'b0;
        cause_q[q] <= QERR_NONE;
        fdisc_q[q] <= 1'b0;
        cflush_q[q] <= 1'b0;
        rb_written_q[q] <= 1'b0;
        msi_written_q[q] <= 1'b0;
      end
      qerr_evt_o <= 1'b0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        size_q[q] <= size_d[q];
        tail_q[q] <= tail_d[q];
        head_q[q] <= head_d[q];
        fptr_q[q] <= fptr_d[q];
        fout_q[q] <= fout_d[q];
        qen_q[q] <= qen_d[q];
        msien_q[q] <= msien_d[q];
        cls_q[q] <= cls_d[q];
        weight_q[q] <= weight_d[q];
        drain_q[q] <= drain_d[q];
        abort_q[q] <= abort_d[q];
        quiet_q[q] <= ~in_flight[q];
        err_q[q] <= err_d[q];
        cause_q[q] <= cause_d[q];
        fdisc_q[q] <= fdisc_d[q];
        cflush_q[q] <= cflush_d[q];
        rb_written_q[q] <= rb_written_d[q];
        msi_written_q[q] <= msi_written_d[q];
      end
      qerr_evt_o <= (err_enter != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register access: decode
  // ---------------------------------------------------------------------------------------------
  assign csr.req_ready = (csr_state_q == CSR_IDLE);
  assign rq_accept = csr.req_valid & csr.req_ready;

  assign rq_q = rq_addr_q[6+:QIDX_W];
  assign rq_word = qword_e'(rq_addr_q[5:2]);
  assign rq_mapped = (rq_addr_q[15:12] == 4'h1) & (32'(rq_addr_q[11:6]) < NUM_QUEUES) &
                     (rq_addr_q[5:2] <= QW_MSI_DATA) & (rq_addr_q[1:0] == 2'b00);
  assign rq_bad = ~rq_mapped | (rq_we_q & ((rq_wstrb_q != '1) | (rq_word == QW_HEAD)));
  assign rq_ring = (rq_word == QW_RING_BASE_LO) | (rq_word == QW_RING_BASE_HI);
  assign rq_ram = rq_ring | (rq_word == QW_MSI_ADDR_LO) | (rq_word == QW_MSI_ADDR_HI) |
                  (rq_word == QW_MSI_DATA);
  assign rq_size_bad = (rq_wdata_q > 32'd15) | in_flight[rq_q];

  // Flop registers read in CSR_EXEC
  always_comb begin
    flop_rdata = '0;
    unique case (rq_word)
      QW_RING_SIZE: flop_rdata = 32'(size_q[rq_q]);
      QW_TAIL: flop_rdata = 32'(tail_q[rq_q]);
      QW_HEAD: flop_rdata = 32'(head_q[rq_q]);
      QW_CTRL: begin
        flop_rdata[QCTRL_ENABLE] = qen_q[rq_q];
        flop_rdata[QCTRL_MSI_ENABLE] = msien_q[rq_q];
        flop_rdata[QCTRL_CLASS] = cls_q[rq_q];
        flop_rdata[QCTRL_WEIGHT_LO+:QCTRL_WEIGHT_W] = weight_q[rq_q];
        flop_rdata[QCTRL_DRAIN] = drain_q[rq_q];
        flop_rdata[QCTRL_ABORT] = abort_q[rq_q];
      end
      QW_STATUS: begin
        flop_rdata[QSTATUS_ERROR] = err_q[rq_q];
        flop_rdata[3:1] = cause_q[rq_q];
        flop_rdata[QSTATUS_BUSY] = q_busy_i[rq_q];
        flop_rdata[QSTATUS_EMPTY] = (head_q[rq_q] == (tail_q[rq_q][PTR_W-1:0] & mask[rq_q]));
        flop_rdata[QSTATUS_DRAINED] = drain_q[rq_q] & quiet[rq_q];
      end
      default: flop_rdata = '0;
    endcase
  end

  // RAM registers: field of the word read in CSR_RAM_DATA, and the merged word for a write
  always_comb begin
    ram_rdata = '0;
    rb_wdata  = rb_word;
    msi_wdata = msi_word;
    unique case (rq_word)
      QW_RING_BASE_LO: begin
        ram_rdata = {rb_word[RB_LO_W-1:0], 6'd0};
        rb_wdata[RB_LO_W-1:0] = rq_wdata_q[31:6];
      end
      QW_RING_BASE_HI: begin
        ram_rdata = 32'(rb_word[RB_W-1:RB_LO_W]);
        rb_wdata[RB_W-1:RB_LO_W] = rq_wdata_q[ADDR_HI_W-1:0];
      end
      QW_MSI_ADDR_LO: begin
        ram_rdata = {msi_word[MSI_LO_W-1:0], 2'd0};
        msi_wdata[MSI_LO_W-1:0] = rq_wdata_q[31:2];
      end
      QW_MSI_ADDR_HI: begin
        ram_rdata = 32'(msi_word[MSI_LO_W+:ADDR_HI_W]);
        msi_wdata[MSI_LO_W+:ADDR_HI_W] = rq_wdata_q[ADDR_HI_W-1:0];
      end
      QW_MSI_DATA: begin
        ram_rdata = msi_word[MSI_W-1-:32];
        msi_wdata[MSI_W-1-:32] = rq_wdata_q;
      end
      default: ram_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Register access: state machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    csr_state_d = csr_state_q;
    rsp_load = 1'b0;
    rsp_rdata_d = '0;
    rsp_err_d = 1'b0;
    csr_wr_size = 1'b0;
    csr_wr_tail = 1'b0;
    csr_wr_ctrl = 1'b0;
    csr_wr_w1c = 1'b0;
    csr_rb_re = 1'b0;
    csr_rb_we = 1'b0;
    csr_msi_re = 1'b0;
    csr_msi_we = 1'b0;
    unique case (csr_state_q)
      CSR_IDLE: begin
        if (rq_accept) begin
          csr_state_d = CSR_EXEC;
        end
      end
      CSR_EXEC: begin
        if (rq_bad) begin
          rsp_load  = 1'b1;
          rsp_err_d = 1'b1;
        end else if (rq_ram) begin
          csr_state_d = CSR_RAM_RD;
        end else if (rq_we_q && rq_word == QW_RING_SIZE) begin
          if (rq_size_bad) begin
            rsp_load  = 1'b1;
            rsp_err_d = 1'b1;
          end else if (!fetch_hold_i[rq_q]) begin
            // Waits while the queue is in fetch stage B or C.
            csr_wr_size = 1'b1;
            rsp_load = 1'b1;
          end
        end else begin
          csr_wr_tail = rq_we_q & (rq_word == QW_TAIL);
          csr_wr_ctrl = rq_we_q & (rq_word == QW_CTRL);
          csr_wr_w1c = rq_we_q & (rq_word == QW_STATUS) & rq_wdata_q[0];
          rsp_load = 1'b1;
          rsp_rdata_d = rq_we_q ? '0 : flop_rdata;
        end
        if (rsp_load) begin
          csr_state_d = CSR_RESP;
        end
      end
      CSR_RAM_RD: begin
        if (rq_ring) begin
          // Fetch stage B has the port; no new grant is made while rb_hold_o is high.
          csr_rb_re = ~rb_re_i;
        end else begin
          csr_msi_re = 1'b1;
        end
        if (csr_rb_re || csr_msi_re) begin
          csr_state_d = CSR_RAM_DATA;
        end
      end
      CSR_RAM_DATA: begin
        csr_rb_we = rq_we_q & rq_ring;
        csr_msi_we = rq_we_q & ~rq_ring;
        rsp_load = 1'b1;
        rsp_rdata_d = rq_we_q ? '0 : ram_rdata;
        csr_state_d = CSR_RESP;
      end
      CSR_RESP: begin
        csr_state_d = CSR_IDLE;
      end
      default: csr_state_d = CSR_IDLE;
    endcase
  end

  assign rb_hold_o = (csr_state_q == CSR_RAM_RD) & rq_ring;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_state_q <= CSR_IDLE;
      rsp_valid_q <= 1'b0;
    end else begin
      csr_state_q <= csr_state_d;
      rsp_valid_q <= rsp_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_accept) begin
      rq_we_q <= csr.req_we;
      rq_addr_q <= csr.req_addr;
      rq_wdata_q <= csr.req_wdata;
      rq_wstrb_q <= csr.req_wstrb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_rdata_q <= rsp_rdata_d;
      rsp_err_q   <= rsp_err_d;
    end
  end

  assign csr.rsp_valid = rsp_valid_q;
  assign csr.rsp_rdata = rsp_rdata_q;
  assign csr.rsp_err = rsp_err_q;

  // ---------------------------------------------------------------------------------------------
  // Ring-base RAM: fetch stage B or a register access reads, register writes write
  // ---------------------------------------------------------------------------------------------
  assign rb_ren = rb_re_i | csr_rb_re;
  assign rb_raddr = rb_re_i ? snap_q_i : rq_q;

  amp_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(RB_W)
  ) u_rb_ram (
    .clk_i     (clk_i),
    .we_i      (csr_rb_we),
    .waddr_i   (rq_q),
    .wdata_i   (rb_wdata),
    .re_i      (rb_ren),
    .raddr_i   (rb_raddr),
    .rdata_o   (rb_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  // The written bit of the word read qualifies the RAM data (never-written words read 0).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rb_vld_q  <= 1'b0;
      msi_vld_q <= 1'b0;
    end else begin
      if (rb_ren) begin
        rb_vld_q <= rb_written_q[rb_raddr];
      end
      if (msi_ren) begin
        msi_vld_q <= msi_written_q[msi_raddr];
      end
    end
  end

  assign rb_word   = rb_vld_q ? rb_rdata : '0;
  assign rb_base_o = rb_word;

  // ---------------------------------------------------------------------------------------------
  // MSI RAM: the MSI engine or a register access (priority) reads, register writes write
  // ---------------------------------------------------------------------------------------------
  assign msi_gnt_o = ~csr_msi_re;
  assign msi_ren   = csr_msi_re | msi_re_i;
  assign msi_raddr = csr_msi_re ? rq_q : msi_q_i;

  amp_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(MSI_W)
  ) u_msi_ram (
    .clk_i     (clk_i),
    .we_i      (csr_msi_we),
    .waddr_i   (rq_q),
    .wdata_i   (msi_wdata),
    .re_i      (msi_ren),
    .raddr_i   (msi_raddr),
    .rdata_o   (msi_rdata),
    .dbg_req_i (1'b0),
    .dbg_addr_i('0)
  );

  assign msi_word   = msi_vld_q ? msi_rdata : '0;
  assign msi_addr_o = {msi_word[MSI_LO_W+:ADDR_HI_W], msi_word[MSI_LO_W-1:0], 2'b00};
  assign msi_data_o = msi_word[MSI_W-1-:32];
endmodule : amp_qm_regs
