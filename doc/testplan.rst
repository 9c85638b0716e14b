Test plan
=========

This page maps each feature of the block to the tests that check it and to the cover points
that show the case was reached. The tests are written from the specification (this document
set and the requirements), never from the RTL; expected values come from the reference model
(``dv/model``) or from Python's ``zlib``.

Environment
-----------

Top-level tests run on ``amp_top`` under Verilator with cocotb and pyuvm (``dv/env/ampenv``):

- Host memory: a cocotbext-axi ``AxiRam`` (``AmpHostMem``) on ``m_axi_*`` whose read and write
  halves are subclassed to keep many bursts in flight and answer each after a programmed latency
  in core cycles (AR to the first R beat; last W beat to B), with per-burst jitter and optional
  out-of-order return across IDs. Random pauses on every channel come from cocotbext-axi pause
  generators (READY low on AW, W and AR; VALID gaps on R and B). An error map makes chosen
  address ranges answer SLVERR or DECERR. An access policy fails any read outside the rings and
  buffers a test opened, and any byte written outside its record, MSI and destination regions.
- Registers: a cocotbext-axi AXI4-Lite manager on ``s_axil_*`` (``AmpRegAgent``), subclassed to
  send single-word accesses with any address and any strobes, with random stalls.
- Clocks (``AmpClocks``): core 500 MHz and register 200 MHz by default with a phase offset; any
  other pair can be set, also within a test. Resets (``AmpResets``): power-on with a falling
  edge before the first clock edge, and pulses of both resets in random order and phase.
- Driver (``AmpDriver``): queue set-up, descriptors built with the model's ``Descriptor``,
  several descriptors per doorbell, ring space from QHEAD reads (which are also checked: QHEAD
  never passes a job whose record is not in memory).
- Monitors and scoreboard (``AmpRecordMonitor``, ``AmpMsiMonitor``, ``AmpScoreboard``): each
  record is captured when all 64 bytes are written and compared with
  ``ampmodel.job.expected_result`` (status, err, bit offset, byte counts, checksum) and with the
  descriptor (queue, job_id, desc_index), in per-queue order; each MSI must follow its record's
  B handshake with the queue's data at the queue's address.
- A cycle watchdog fails a test that passes its core-cycle budget; every test has a fixed seed.
- Protocol checkers bound at ``amp_top`` (``dv/sva/axi``): ``amp_axi4_mgr_chk`` on the AXI4
  manager port and ``amp_axil_sub_chk`` on the AXI4-Lite subordinate port, with assertions on.

``dv/tests/top/test_top.py`` builds each configuration once (server; bring-up with
``rtl/top/amp_bringup.f``) in ``build/top/<config>/`` and runs every ``dv/tests/top/tb_*.py``
module as one pytest test per configuration (``make test``). The build uses ``--assert``,
``--x-assign unique``, ``--x-initial unique`` and ``+verilator+rand+reset+2`` so that no test
relies on initial values, and includes every checker list ``dv/sva/<dir>/<dir>.f``. Unit
benches live in ``dv/tests/units/<unit>``.

Status column: *exists* means the test file is in the repository; *planned* means it is not
written yet (the feature is not built, or the test is still to come). Whether a test passes is
recorded in the known-issues list, not here.

Registers, clocks and resets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - ID, VERSION, CONFIG0..2 per configuration
     - ``tb_regs_basic``
     - both configurations
     - exists
   * - Reset values, RW masks, reserved bits read 0, no aliasing between queue blocks
     - ``tb_regs_basic``
     - first, middle and last queue block
     - exists
   * - Response rules: RO write, RING_SIZE > 15, partial strobes (0x0 to 0xE), misaligned
       addresses (SLVERR, reads 0); unmapped words, queue offsets 0x28..0x3C, blocks of
       ``q >= NUM_QUEUES`` (DECERR before the other rules)
     - ``tb_regs_basic``
     - every strobe class; every unmapped class
     - exists
   * - Cycle counter and CYCLE_HI snapshot
     - ``tb_regs_basic``, ``tb_regs_ratio``
     - counter bracketed by request and response times
     - exists
   * - Register crossing at several clock ratios, back-to-back and stalled accesses
     - ``tb_regs_ratio``
     - 500/200, 250/333, 500/499.5, 500/50, 125/500 MHz; AXI4-Lite stalls on and off
     - exists
   * - Reset under register and job traffic; accesses right after the release; recovery
     - ``tb_reset_traffic``
     - a reset hit jobs in flight (asserted); five resets in random order and phase
     - exists
   * - Random soak: rounds of compress (every format, level fast and default, every huff mode,
       lanes 0/1/2/4, primes, up to split-sized), decompress (zlib streams of levels 0 to 9 and
       every strategy in every frame; a stateful stream split into 2 to 6 jobs) and NOP jobs on
       up to six queues of both classes, AXI SLVERR/DECERR on sources and outputs, a queue abort
       and restart, a reset under traffic and a clean round after it, latency, jitter,
       reordering and backpressure on every channel; records against the model, outputs against
       the model and zlib, stateful outputs concatenated against the plain bytes
     - ``tb_soak`` (one seed in ``make test``; ``make soak`` for more seeds and rounds)
     - every placed error range hit, the reset found jobs in flight, an abort round aborted a
       job (asserted)
     - exists
   * - AXI4-Lite protocol: response held until accepted, one response per request, response
       time bound, no EXOKAY, reset values
     - ``amp_axil_sub_chk`` (every top test)
     - ``c_b_stall``, ``c_r_stall``, ``c_w_before_aw``, ``c_two_writes_pending``
     - exists

Queues, descriptors, records and interrupts
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - NOP record fields, QHEAD, MSI address and data, MSI only with MSI_ENABLE and flag_irq,
       cycle stamps between descriptor arrival and record AW
     - ``tb_nop_single``
     - ring wraps; ring crossing 4 KiB; first and last queue; MSI data changed
     - exists
   * - Several queues, per-queue order, several descriptors per doorbell, small rings
     - ``tb_nop_multi``
     - rings of 2, 4, 8 and 32 entries wrap (asserted); doorbells of 1 to 4 descriptors
     - exists
   * - No fetch past QTAIL; descriptor reads inside the ring
     - ``tb_nop_single``, access policy in every test
     - quiet periods after each job
     - exists
   * - Descriptor fetch SLVERR and DECERR: ERROR and CAUSE, QERR, IRQ_STATUS, irq_o with and
       without IRQ_ENABLE, W1C, queue stopped, other queues unaffected, restart
     - ``tb_fetch_error``
     - error on the first, second and third descriptor of a doorbell; ``c_fetch_err``
     - exists
   * - Record and MSI write errors (RECORD_WR, MSI_WR): QHEAD held, later records dropped,
       irq_o, W1C, recovery by RING_SIZE rewrite or by clearing ERROR alone; a second error on
       a queue in error; several queues in error
     - ``tb_cmpl_write_error``, ``tb_cmpl_error_resume``, ``tb_qerr_multi``
     - SLVERR and DECERR on a record and on an MSI; a dispatched job finishing during the flush;
       ``c_record_wr_err``, ``c_msi_wr_err``, ``c_two_queues_in_error``, ``c_b_slverr``,
       ``c_b_decerr``
     - exists
   * - Queue and block enables, RING_SIZE SLVERR while busy, BUSY and IDLE, 63-descriptor
       doorbells with wrap, QTAIL modulo the ring size, all queues at once
     - ``tb_queue_control``
     - ring of 2^15 entries; every queue of the configuration
     - exists
   * - Records in ring order while jobs finish out of order across lanes; on the AXI bus
       (scoreboard, every top-level test): per queue each record's first AW after the previous
       record's last AW, and every destination write issued before the record answered (B)
       before the record's first AW
     - ``tb_queue_order``
     - a short job done before an older long one (asserted)
     - exists
   * - Completion address bits 63:48 ignored
     - ``tb_cmpl_addr_high``
     - NOP and invalid descriptor
     - exists
   * - Reset of one clock domain alone under traffic, at two clock ratios
     - ``tb_reset_one_domain``, ``tb_reset_ratio``
     - register accesses during a held core reset (answered SLVERR)
     - exists
   * - Aggregate read rate with every compress lane streaming, 200-cycle memory (the
       one-requester figure is the read DMA unit bench's ``tb_rdma_throughput``)
     - ``tb_rd_throughput``
     - checked against 95 % of 32 B/cycle (server); printed on bring-up
     - exists
   * - Descriptor validation, every rule and the rule order
     - ``tb_invalid_desc``, ``tb_compress_invalid``
     - each error code at least twice (asserted); two faults at once; NOP with garbage fields;
       ``cg_qm_record`` (``cp_status``, ``cp_err``: a bin per status and error code)
     - exists
   * - NOP latency, doorbell to record visible, 100-cycle memory
     - ``tb_nop_latency``
     - printed per configuration (no target in the requirements)
     - exists
   * - Records and MSI through the DMAs under latency, jitter, reordering and backpressure;
       records at unaligned addresses
     - ``tb_dma_backpressure``
     - pauses on all five channels; unaligned records (asserted); ``c_aw_wait``, ``c_w_wait``,
       ``c_ar_wait``, ``c_r_wait``, ``c_r_gap``, ``c_b_gap``
     - exists
   * - Weighted round robin inside a class: shares of fetched descriptors (compress and NOP
       phases) in the ratio of WEIGHT + 1 (1:2:4) over windows in which every queue has posted,
       unfetched descriptors; compress dispatch shares printed; dispatch shares of decompress
       jobs (inflate-lane port handshakes) checked for class 0 and class 1 over the longest run
       of dispatches at which every queue had a cached job waiting, each count within
       ``2 w (1 - w / W)`` of its WRR share (whole rounds plus a part round at each end)
     - ``tb_queue_qos_wrr``
     - three queues backlogged at once (asserted); a dispatch window of at least four rounds
       (asserted)
     - exists
   * - Weighted round robin order at dispatch and at fetch: four class-0 queues (WEIGHT 1, 3,
       0, 2) backlogged (server: a long class-1 job holds the second inflate lane, so class-0
       jobs dispatch one at a time); every run of consecutive dispatches (``JOB_DISPATCH``
       events) and of fetches (fetch-port commands) at which every queue requested is the
       rule's order from some starting state (credits, last grant; model ``ampmodel.qos``),
       each fetch within its credits; counts over each run of three rounds or more within
       ``2 w (1 - w / W)``
     - ``tb_queue_qos_dispatch``; model ``test_model_qos``
     - a run of three rounds at dispatch and at fetch (asserted)
     - exists
   * - Strict priority between the classes: each class-1 job's latency under a class-0 flood
       bounded by the jobs in service and one fetch
     - ``tb_queue_qos_class``
     - the flood outlasts every class-1 job (asserted)
     - exists
   * - Drain: no fetch after DRAIN, jobs in the cache complete, DRAINED only then, doorbells
       kept, resume
     - ``tb_queue_drain``
     - doorbells during the drain (asserted)
     - exists
   * - Abort under traffic: records in ring order, each the model's or ABORTED, ABORT and
       ENABLE cleared, QHEAD one past the last fetched, other queues byte for byte, restart;
       with an AXI read error on another queue's job
     - ``tb_queue_abort``, ``tb_queue_abort_err``; ``amp_qm_abort_chk`` in every top test
     - abort while the aborted jobs' reads return and their IDs are reused by other queues
       (asserted, counted); ``c_abort_done``, ``c_abort_busy``, ``c_discard``
     - exists
   * - Completions of one queue at 200-cycle write responses: ring order, each MSI after its
       own record's B; jobs per 1,000 cycles printed (NOP and 4 KiB compress)
     - ``tb_cmpl_pipelined``
     - records in flight counted and printed
     - exists
   * - Table-builder wait of a lane whose holding buffer is full (per-lane table credit)
     - ``tb_compress_table_credit``
     - segment 1's output larger than its holding buffer (asserted)
     - exists
   * - The table credit's circular case (table builder page): every lane's token-buffer input
       and encoder output stalled by held write data, a lane with its last token beat of a
       block out, the next block closed and no free table half; completion and outputs
     - ``tb_compress_table_credit_hold``; credit properties of ``dv/sva/tokbuf`` and
       ``dv/sva/enc`` in every top test
     - on every lane of both jobs, after the settle cycles: both stalls, two closed blocks in
       the token buffer (model block cut against the tokens taken), every request with its
       result, ``U = 2`` and ``res_ready`` low (asserted); the narrow state (the next block
       closed with its request withheld) on the tuned segment's lane of the dynamic job
       (segment 2 on server, 1 on bring-up; asserted)
     - exists
   * - AXI4 manager protocol: VALID held, payload stable, INCR, at most 8 full-width beats, no
       4 KiB crossing, WLAST on the AW length, outstanding limits, AxCACHE/AxPROT/AxQOS of the
       integration guide (AWQOS F on records and MSI, checked by the scoreboard), reset values
     - ``amp_axi4_mgr_chk`` (every top test)
     - ``c_aw_full_burst``, ``c_w_before_aw``, ``c_r_multi_outstanding``, ``c_aw_page_end``,
       ``c_ar_page_end``
     - exists

Compression (rows of the requirements' verification plan)
---------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - Output byte for byte equal to the model; every output inflated by zlib to its input
     - ``tb_compress_basic``, ``tb_compress_random``, ``tb_compress_gather``,
       ``tb_compress_large``, ``tb_compress_align``
     - every format and level; lengths 0 to 1 MiB; every bus-word start and end offset;
       gather lists; ``cg_qm_compress_job`` (``x_fmt_level``, ``x_fmt_huff``, ``cp_lanes``,
       ``cp_gather``)
     - exists
   * - All lanes busy with different jobs; memory latency and backpressure do not change the
       output
     - ``tb_compress_lanes``, ``tb_compress_timing``
     - source reads of every lane overlapping (asserted); five memory timings
     - exists
   * - Overlapping matches at every distance 1 to 15
     - ``tb_compress_overlap``
     - each distance in the model's tokens (asserted); ``cg_enc_match`` (``cp_dist``
       ``d_1`` to ``d_15``)
     - exists
   * - Early end of a segment after a source read error
     - unit ``tb_mlane_truncate``; top ``tb_compress_axi_err``
     - D from 0 to past the window; inside the prime; empty last beat
     - exists
   * - Match of length 258 at distance exactly the window; overlapping matches of period
       1 to 15; several blocks; 65535-byte block limit
     - ``tb_compress_corner``; unit ``tb_mlane_long``, ``tb_mlane_overlap``
     - distance = CWIN_BYTES; periods 1..15; ``cg_enc_match`` (``cp_len`` ``len_258``,
       ``cp_dist`` ``d_max``)
     - exists
   * - Match reaching back across a segment boundary into primed history: length 258 at
       distance exactly the window
     - unit ``tb_mlane_prime``; top ``tb_compress_prime_edge``
     - the match in the model's tokens at the last segment's start (asserted)
     - exists
   * - Two hash updates to a bank in the cycle it is read; bank-conflict drops
     - unit ``tb_mlane_bank``
     - drop counts against the model
     - exists
   * - Lane throughput, stalls, reset
     - unit ``tb_mlane_throughput``, ``tb_mlane_stall``, ``tb_mlane_reset``,
       ``tb_mlane_random``, ``tb_mlane_directed``
     - CLANE_BYTES per cycle
     - exists
   * - Segment split, priming and ordered output: lanes 0, 1, 2, 4 with prime 0, 8K and 32K,
       every format and level, random lengths and alignments, plain and gather sources;
       combined checksums; zlib inflates every output
     - ``tb_compress_split``, ``tb_compress_split_24``
     - jobs below the split minimum; lanes above NUM_CLANES clamped; prime clamped to the
       window (bring-up)
     - exists
   * - Segment conveyor: jobs at every segment-count threshold of the split rule (1 to 8
       segments on server, 1 to 4 on bring-up), two segments per lane, an AXI read error and an
       abort in a middle segment while later segments run, a capacity ending the job in its
       third segment; model and zlib on every output
     - ``tb_compress_conveyor``
     - each threshold's count from the split rule typed apart from the model (asserted); later
       segments running at the error (asserted)
     - exists
   * - Priming at 2W bytes per cycle: cycles per KiB of prime, tokens and drops after a prime
     - unit ``tb_mlane_prime_rate``, ``tb_mlane_prime``
     - 2W prime bytes per cycle over the middle of the prime (printed); drops against the model
     - exists
   * - Holding buffer full: the lane waits; compaction through a provisional region
     - ``tb_compress_compaction``
     - compaction reads of the destination (asserted; the engine is not built, known issue)
     - exists
   * - Early stop of an overflowing split job: lanes stop, reads drain, nothing past the
       capacity
     - ``tb_compress_early_stop``
     - the job ends within 25 % of the lanes' bound for the whole job (asserted)
     - exists
   * - AXI read or write error in one segment of a split job with reordering memory; other
       jobs' outputs unaffected while IDs are reused
     - ``tb_compress_split_err``
     - SLVERR on a source read, DECERR on a destination write
     - exists
   * - huff=dynamic and huff=auto over formats, levels and mixes, split and whole; block types
       read back from the stream
     - ``tb_compress_dynamic``
     - auto: stored on random bytes, fixed on tiny inputs (asserted); ``c_stored``,
       ``c_fixed``, ``c_dynamic`` (``amp_htb_chk``)
     - exists
   * - Histograms that push a code past 15 bits; a single distance code; no match; a single
       literal
     - ``tb_compress_huff_corner``; unit ``tb_htb_skewed``, ``tb_htb_degenerate``
     - unlimited tree depth above 15 (asserted on server; printed on bring-up)
     - exists
   * - Every lane asking the table builder at once
     - ``tb_compress_htb_contend``; unit ``tb_htb_lanes``
     - all lanes' requests valid in one cycle (asserted); ``c_all_request``
     - exists
   * - Output overflow, AXI read and write errors; no valid descriptor unsupported
     - ``tb_compress_overflow``, ``tb_compress_axi_err``, ``tb_compress_unsupported``
     - capacity 0, 1, one short, exact; every huff and lanes value, largest prime
     - exists
   * - 4 KiB lanes=1 on 100-cycle memory within 1,200 cycles (fixed) and 2,400 (dynamic)
     - ``tb_compress_latency``, ``tb_compress_latency_dyn``
     - server figures checked against the targets; bring-up printed
     - exists
   * - One lane's sustained rate on 512 KiB (8 B/cycle server, 4 bring-up)
     - ``tb_compress_rate``
     - doorbell to record and first R to last W, printed and checked
     - exists
   * - 27 input bytes per cycle on 512 KiB, prime 8K, lanes 4, 200-cycle memory (dynamic;
       fixed printed); lanes=4 prime=32K output within 3 % of lanes=1
     - ``tb_compress_throughput``, ``tb_compress_throughput_fixed``, ``tb_compress_size``
     - compression ratio printed beside zlib levels 1 and 6
     - exists
   * - Level best (eight-slot chains, two-position lazy): tokens and event counts against the
       model in the match lane; chain depths 1 to 8 and a ninth candidate lost, the nice stop,
       slot ties, deferral at p+1 and p+2, ties that do not defer, the good-enough skip,
       distance exactly the window and past it, chains past 4 windows (stored position width),
       a candidate in the prime, 258 at distance the window, level 3 as default; random
       segments with random BEST_NICE and BEST_GOOD among fast and default ones, with stalls
     - unit ``tb_mlane_best_directed``, ``tb_mlane_best_wrap``, ``tb_mlane_best_random``
     - each case counted from the model's events on the inputs (asserted); drop, literal,
       match and chain-depth counts against the model
     - exists
   * - Level best input rate: at least CLANE_BYTES / 4 bytes per cycle in search windows
       (2 server, 1 bring-up) and CLANE_BYTES / 2 in prime windows, on zeros, random bytes,
       a four-letter alphabet, runs, overlaps, text, one-bank trigrams and full chains
     - unit ``tb_mlane_best_rate``
     - middle-half rate of each input (asserted)
     - exists
   * - Level best jobs: every format with huff fixed, dynamic and auto, lanes 0, 1, 2, 4,
       primes, a split job, short capacities, backpressure and reordering; BEST_NICE and
       BEST_GOOD written and read back, jobs predicted with them; descriptor validation of
       level 2 (valid) and 3 (BAD_LEVEL)
     - ``tb_compress_best``, ``tb_compress_best_invalid``
     - at least one job of the written lengths differs from the reset lengths' output
       (asserted); the level-3 faults' codes in validation order (asserted)
     - exists
   * - Level best on the 512 KiB mix, prime 8K, lanes 4: input B/cycle of the job and per
       lane, output size against zlib levels 6 and 9 and the model's default and fast levels;
       at most 105 % of zlib level 6's size (server); BEST_NICE / BEST_GOOD reset values from
       the model's sizes on the mix
     - ``tb_compress_best_mix``; model ``test_model_best_lengths``
     - size target asserted on server; the reset pair the smallest of the measured pairs
       (asserted)
     - exists

Decompression (rows of the requirements' verification plan)
-----------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - zlib streams at levels 0 to 9 with the default, filtered, Huffman-only, RLE and fixed
       strategies, in raw, zlib and gzip form, inflate correctly
     - ``tb_inflate_zlib``, ``tb_inflate_fixed``, ``tb_inflate_dynblock``
     - every level x strategy x format (server; levels 0, 1, 6, 9 on bring-up); small memLevel
       and window bits (many short dynamic blocks); ``cg_ilane_block`` (``cp_btype``),
       ``cg_qm_inflate_job`` (``cp_fmt``)
     - exists
   * - Round trip: the engine's compress outputs decompressed by the engine
     - ``tb_inflate_roundtrip``
     - every format
     - exists
   * - Both lanes busy; memory timing does not change results; AXI errors on reads and writes
     - ``tb_inflate_lanes``, ``tb_inflate_axi_err``
     - two lanes writing at once (asserted, server)
     - exists
   * - gzip optional fields, header CRC, fields cut off
     - ``tb_inflate_gzip``
     - every combination of FTEXT, FHCRC, FEXTRA, FNAME, FCOMMENT; ``cg_ilane_gzip_flags``
     - exists
   * - Every data error with its bit offset; truncation; trailing bytes
     - ``tb_inflate_errors``
     - each error code of the decompression semantics page; ``cg_qm_record`` (``cp_err``)
     - exists
   * - Output overflow
     - ``tb_inflate_capacity``
     - capacities 0, 1, mid-stream, one short, exact
     - exists
   * - Overlapping copies at distances 1 to 15; distance 32768
     - ``tb_inflate_overlap``
     - each distance 1..15 at every length class; 32768 after a 32 KiB stored block;
       ``cg_ilane_copy`` (``cp_dist``), ``c_copy_max``, ``c_copy_far``
     - exists
   * - Dynamic-Huffman blocks (table decode, two-level lookup): zlib streams, many short
       blocks, hand-built tables
     - ``tb_inflate_dynblock``; unit ``tb_ilane_dynamic``
     - 15-bit codes, a single one-bit distance code, no distance code
     - exists
   * - Faulty dynamic headers, each error with its code and bit offset
     - ``tb_inflate_dynerr``; unit ``tb_ilane_dynerr``
     - oversubscribed, incomplete, repeat with no previous length, too many lengths, no
       end-of-block code, two faults in one header
     - exists
   * - Stateful jobs: a stream split over 2 to 20 jobs gives the output and totals of one job;
       the context record against the model; continuing jobs dispatched only after every
       earlier job of the queue
     - ``tb_inflate_stateful``, ``tb_inflate_stateful_err``; unit ``tb_ilane_stateful``
     - splits inside a header, inside a stored block, between a length and its distance;
       distance beyond the history across jobs; ``cg_qm_inflate_job`` (``cp_stream``),
       ``c_cont_dispatch``, ``c_ctx_save``, ``c_ctx_restore``
     - exists
   * - Context saves inside a dynamic block (phases ``DYN_LENS`` and ``HUFF``) on lanes whose
       last context read ended with an AXI error beat; the next job on the same and the other
       lane
     - ``tb_inflate_ctx_dyncut``
     - the record byte for byte against the model, output against Python's zlib, lanes
       asserted on the dispatch ports
     - exists
   * - Source read errors (SLVERR, DECERR) on one beat inside a zlib or gzip header or trailer
       of a stateful job: ``AXI_RD_ERR`` with the beat's code at bit 0, no context record
       written, the queue going on
     - ``tb_inflate_hdr_rderr``
     - failing beat inside FEXTRA, FNAME, FCOMMENT (source ending past the header, or cut
       inside it after the beat), on the zlib header's two bytes, on DICTID after D is loaded,
       on the Adler-32 or CRC-32/ISIZE trailer of a continuing job with and without ``last``;
       layout, beat fields and cuts asserted on the model's parse; counts within the bytes
       before the beat; no write into the context buffer, its content unchanged; the beat
       read
     - exists
   * - A context save in phase ``DYN_LENS`` within the fixed code's build after a core reset
       (593 cycles): a stateful stream's first job posted right after the release, the save's
       code lengths read from the code-length store while the builder is idle; twice (zlib
       and gzip, two cuts), each after a release of both resets
     - ``tb_inflate_reset_dynlens``; ``amp_ilane_build_chk`` (``a_build_len_rd_idle``) in
       every top test and the inflate lane's unit bench
     - the save due (the job's output status back at its lane) fewer than 593 core cycles
       after the release (asserted); phase ``DYN_LENS`` with code lengths in the model's record
       (asserted); the record byte for byte against the model, both records against the model,
       output against Python's zlib; ``c_build_len_rd``
     - exists
   * - Queue abort during a stateful job's context save: the save runs to its end (the model's
       record, nothing around it), record ABORTED (or OK), no assertion, the queue goes on
     - ``tb_inflate_abort_save``; ``amp_ilane_ctx_chk`` in every top test
     - abort written when the first context burst is on AW, context bursts after it
       (asserted); ``c_ctx_aborted_save``
     - exists
   * - 3 output bytes per cycle per lane with both lanes busy, level-6 dynamic streams
     - ``tb_inflate_throughput``; unit ``tb_ilane_rate_dynamic``
     - literal-only and match-only streams printed beside it
     - exists

Preset dictionaries
-------------------

Rows of the formats page's *Preset dictionaries* and validation checks 2, 3, 10 and 11. Python's
``zlib`` with ``zdict`` is the independent implementation; the model's self-test is
``dv/model/tests/test_model_dict.py``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 30 14

   * - feature
     - tests
     - cases and cover points
     - status
   * - Compress with D: segment 0 primed with all of D, zlib header with FDICT and DICTID, D
       outside the checksum, trailer and counts; output byte for byte against the model and
       inflated by ``zlib.decompressobj(zdict=D)``
     - ``tb_dict_compress``; model ``test_model_dict``
     - D of 1 to 32768 bytes at any alignment, raw and zlib, every level and huff mode, lanes
       1/2/4 on whole jobs, split jobs (lanes 2, 4, auto; primes 4K, 8K, 32K), a match of
       length 258 at the window's distance into D, an empty source; plain jobs between them.
       A later segment's prime reaching into D: model only (the split rule keeps every later
       segment at ``seg_start >= 32768 >= prime``)
     - exists
   * - Decompress with D: raw history preloaded; zlib FDICT with DICTID checked (DICT_MISSING,
       DICT_MISMATCH at bit 16); FDICT clear ignores D; stateful streams carry D in the history
     - ``tb_dict_inflate``; model ``test_model_dict``
     - ``zlib.compressobj(zdict=D)`` streams, levels 0 to 9, every strategy; distance 32768
       into D, raw and zlib; a distance beyond output plus D (model); stateful streams of 2 to 4
       jobs whose first job carries D, cut inside DICTID and before FLG, with the context
       record against the model (``dict_len``, ``dict_id``, the history with D)
     - exists
   * - LZ4 block decompress (formats page, *LZ4 and Zstandard jobs*; inflate lane page, *LZ4
       decoder*): lz4-package blocks, default and high-compression modes, 0 to 32,768 bytes;
       overlapping copies at offsets 1 to 15; long literal and match lengths; every LZ4 error
       on a hand-written block with the queue going on; LZ4 validation (``LZ4_OPTION``,
       ``BAD_FORMAT``); LZ4 and zlib jobs on both lanes at once; the rate on 32 KiB jobs
     - ``tb_lz4_inflate``
     - outputs against the lz4 package's input, checksum against ``zlib.crc32``; checker
       ``amp_ilane_lz4_chk`` cover points (a copy part of a long match, each error code)
     - exists
   * - LZ4 source read errors (SLVERR, DECERR) on a burst that begins at a token after a match,
       right after a literal run and inside a literal run: ``AXI_RD_ERR``, the queue going on
     - ``tb_lz4_src_err``
     - cuts from the model's decoder on prefixes; output a prefix of the block's, no more than
       the bytes before the burst give
     - exists
   * - LZ4 far history: offsets 32,769 to 65,535, 40 KiB to 512 KiB blocks, a far read waiting
       for its B responses, the 6 B/cycle rate target on the 512 KiB mix
     - ``tb_lz4_far``
     - fails: far history is not built (known issues)
     - exists
   * - LZ4 compression rule and block decoder in the reference model (compression page, *LZ4
       compression*; formats page): model blocks at levels fast, default and best, 0 bytes to
       512 KiB, runs past 258 bytes, end rules and the bound; the model decoder on lz4-package
       blocks (default and high-compression, offsets to 65,535, overlaps 1 to 15) and every
       error with its offset; validation check 12
     - model ``test_model_lz4``
     - model blocks decompressed by ``lz4.block``; the decoder against the package's inputs
     - exists (no LZ4 compression RTL yet)
   * - Zstandard decoder in the reference model (formats page, *Zstandard errors and offsets*):
       the package's streams at levels -7 to 19 with and without checksum and content size, 0
       bytes to 512 KiB, windows to 8 MiB, several and skippable frames; every block type,
       literals mode, weight encoding, stream count and sequence mode reached (counted); every
       error code at its offset; XXH64; check 13
     - model ``test_model_zstd``
     - outputs against the ``zstandard`` package's inputs and decoder; XXH64 against its frame
       checksums
     - exists (no Zstandard RTL yet)
   * - Format codes and the build's formats (formats page, check 4): the model's default build,
       check 13's order, LZ4 jobs through the model's job dispatch, one definition per code
     - model ``test_model_formats``; ``tb_invalid_desc``, ``tb_compress_invalid``
     - validation codes from the model; the error enums against ``amp_pkg::err_e``
     - exists
   * - Invalid dictionary descriptors and read errors on D
     - ``tb_dict_invalid``; model ``test_model_dict``
     - ``dict_len`` 0, 32769, 65535 and a decompress without ``flag_first`` (BAD_DICT), gzip
       with either opcode (DICT_GZIP, before BAD_DICT), ``dict_addr`` bits 63:48 (BAD_ADDRESS),
       dictionary fields without ``flag_dict`` (RSVD_NONZERO), a NOP with them (valid);
       SLVERR and DECERR on D's read of compress and decompress jobs (AXI_RD_ERR), the queue
       going on
     - exists

DMA units (unit benches)
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - Read DMA: alignment, 4 KiB splits, gather, skip, errors, abort, credit isolation and
       the shared pool (reserved minimum, cap), outstanding limit, throughput, random
     - ``dv/tests/units/rdma``: ``tb_rdma_align``, ``tb_rdma_gather``, ``tb_rdma_skip``,
       ``tb_rdma_error``, ``tb_rdma_abort``, ``tb_rdma_isolation``, ``tb_rdma_credit``,
       ``tb_rdma_outstanding``, ``tb_rdma_throughput``, ``tb_rdma_random``, ``tb_rdma_reset``
     - every start alignment; abort with IDs outstanding
     - exists
   * - Write DMA: alignment, capacity cut, B errors, priority ports, outstanding limit,
       throughput, random
     - ``dv/tests/units/wdma``: ``tb_wdma_align``, ``tb_wdma_capacity``, ``tb_wdma_berr``,
       ``tb_wdma_priority``, ``tb_wdma_outstanding``, ``tb_wdma_throughput``,
       ``tb_wdma_random``, ``tb_wdma_reset``
     - capacity 0 and exact; error mid-stream
     - exists

Table builder (unit bench)
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - Every table, header and block type against the model, with lane agents and random
       backpressure: random, skewed (Fibonacci), degenerate and full histograms, huff=auto
       choices and ties, bit position tracking, all lanes at once, reset under traffic; the
       latency and sustained rate against the architecture's budgets
     - ``dv/tests/units/htb``: ``tb_htb_smoke``, ``tb_htb_random``, ``tb_htb_skewed``,
       ``tb_htb_degenerate``, ``tb_htb_full``, ``tb_htb_auto``, ``tb_htb_ties``,
       ``tb_htb_pos``, ``tb_htb_lanes``, ``tb_htb_reset``, ``tb_htb_rate``
     - 15-bit and 7-bit limits reached; m = 0 and 1 in each alphabet; stored, fixed and
       dynamic chosen
     - exists

Inflate lane (unit bench)
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - Inflate lane against the model on its own ports (read port with gaps, latency, errors
       and abort drain; write port with capacity, status latency and errors): formats, levels,
       gzip headers, copies, every data error, truncation, capacity, AXI errors, dynamic
       blocks and their errors, stateful jobs through context-port memory models, back-to-back
       jobs, reset under traffic, stored, fixed-code and dynamic rates
     - ``dv/tests/units/ilane``: ``tb_ilane_*``
     - all 32 gzip flag combinations; distances 1..15 and 32768; every prefix of short
       streams
     - exists

Debug and performance unit
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 38 10

   * - Feature
     - Test
     - Cover points
     - Status
   * - Counters with event select against the testbench's and the model's counts (cycles, AR
       and AW handshakes, records, errors by status, bytes per lane, literal and match tokens,
       match-length bins, HASH_BANK_DROP per lane, inflate bytes); the requirements' example
       PERF_SEL[5] = HASH_BANK_DROP.lane2
     - ``tb_dbg_counters``
     - every event kind the testbench can count
     - exists
   * - FREEZE, SNAPSHOT, CLEAR, counter load, overflow with PERF_OVF, COUNTER_OVF and irq_o
     - ``tb_dbg_snapshot_freeze``
     - a wrap past 2^64 - 1; ``c_counter_overflow``
     - exists
   * - Job trace ring: every record field against the completion records and the model, wrap,
       JTRACE_HEAD; JTRACE_DROPS with a flood of completions (JTRACE_HEAD + JTRACE_DROPS equals
       the records issued, at least one drop); each record issued in the flood, dropped or
       kept, against the bounds of the 4-record trace queue's level at its issue cycle (a kept
       record counted until its last data beat; record-issued pulses, trace-port opens and last
       beats sampled at the top level)
     - ``tb_dbg_jtrace``
     - the ring wraps and records are dropped (asserted); ``c_jtrace_drop``
     - exists
   * - Event trace: triggers on queue, job ID (TRACE_TRIG = job_id:0x2a) and error, pre- and
       post-trigger counts, WRAPPED, WPTR, entry types and order
     - ``tb_dbg_trace_trigger``
     - each trigger kind; ``cg_dbg_trigger``
     - exists
   * - Halt at a block boundary and single-block step on compress and inflate jobs; halt at a
       job boundary
     - ``tb_dbg_halt_step``
     - one stop per block (asserted); ``cg_dbg_step``
     - exists
   * - Halt at a block boundary of a huff=fixed compress job before its first token beat, held
       600 cycles, then RUN; the same with one step: output byte for byte against the model,
       zlib inflates it, status OK and the model's bytes_produced
     - ``tb_compress_fixed_halt``
     - halt written 100 cycles or more before the first source beat (asserted)
     - exists
   * - Debug reads of hash tables, histograms, code tables and histories against the model;
       refused while not halted
     - ``tb_dbg_reads``; unit ``tb_mlane_dbg`` (smoke test)
     - every target; ``cg_dbg_read``
     - exists
   * - Counters and traces on against off: throughput loss on the 512 KiB compress (server) and
       the inflate throughput job, target under 1 %
     - ``tb_dbg_overhead``
     - printed
     - exists
   * - Debug read and halt handshakes, register window
     - ``dv/sva/dbg`` (bound at ``amp_top`` and ``amp_dbg``) in every top test
     - \-
     - exists

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` (``run_formal.py``: one worker per
CPU, one line per proof with its result and wall time; the run fails on any proof that is not
proved, that is failed, undecided, timed out or not run, and on a missing tool). Each proof is a
harness module ``amp_fv_<block>`` around the unmodified RTL: a reference model or ghost state
written from the block's specification, input constraints (``assume``) for the neighbours'
contracts, and immediate assertions of one expression each (Yosys with ``read_slang`` proves no
SVA implication or sequence). Every assertion ``f_<name>`` of a harness has its concurrent SVA
twin ``a_<name>`` (or the twin named in parentheses) in the bound checker named below, which
Verilator runs in the tests named; a harness's ``assume`` of a neighbour's contract is an
assertion of that neighbour's checker. The exceptions are invariants that relate the RTL to the
harness's own model of its neighbours and exist only to make the induction go through:
``f_state_release`` (``rdma_idfree``), ``f_state_entries``, ``f_state_counts``,
``f_state_loader`` (``enc_credit``), ``f_state_counter`` and ``f_state_rq``
(``tokbuf_credit``); they have no twin.
Proofs are full (``mode prove``): ``abc pdr``, or k-induction with ``smtbmc yices`` at the depth
given, where the ``f_state_*`` assertions (the block's state equal to the reference's) make the
properties inductive. Parameters are the small values given, where the block scales.

.. list-table::
   :header-rows: 1
   :widths: 16 22 36 26

   * - Proof (``.sby``), engine
     - Block, parameters, environment
     - Properties (``f_`` in the harness, ``a_`` twin)
     - SVA twin, run in Verilator by
   * - ``fifo_sync``, abc pdr
     - ``amp_fifo_sync``, DEPTH 3 (a wrap that is not a power of two), WIDTH 2; inputs free,
       reset at any time
     - ``push_ready`` (not full, or a pop in the same cycle), ``valid_level``,
       ``level_range``, ``level_model`` (twins ``a_level_push``, ``_pop``, ``_hold``),
       ``data_order`` (a reference queue)
     - ``amp_fifo_sync_chk`` (``dv/sva/common``), every instance: unit benches
       ``dv/tests/units/{rdma,wdma,htb}`` and every top-level test
   * - ``skid_buffer``, abc pdr
     - ``amp_skid_buffer``, WIDTH 2; inputs free
     - ``count_range``, ``valid_count``, ``ready_count``, ``out_hold``, ``data_order``
     - ``amp_skid_buffer_chk``: as above
   * - ``rr_arb_n4``, ``_n3``, ``_n2``, abc pdr
     - ``amp_rr_arb`` (the table builder's request arbiter, advance = a request taken), N 4,
       3, 2; requests and advance free
     - ``onehot``, ``grant_requester``, ``grant_any``, ``grant_valid``, ``grant_index``,
       ``rr_pick`` (the first requester at or after a reference pointer), ``bounded_wait``
       (at most N - 1 used grants to others)
     - ``amp_rr_arb_chk``: as above; the table builder's instance in ``tb_htb_lanes`` and
       ``tb_compress_htb_contend``
   * - ``cdc_handshake``, abc pdr, two free clocks
     - ``amp_cdc_handshake``, REQ_W = RSP_W = 2; both domains reset together (each toggle
       reset tied to its side's reset), then no reset; synchronizers ideal (no metastability
       model)
     - ``src_ready`` (only with no transaction open), ``dst_req_open``, ``dst_req_data``,
       ``dst_hold``, ``src_rsp_answered``, ``src_rsp_data`` (ghost transaction numbers)
     - ``amp_cdc_handshake_chk`` (checked while neither domain is in reset): every top-level
       test's register accesses (``tb_regs_basic``, ``tb_reset_one_domain``)
   * - ``csr_xing_core1``, ``_reg1``, ``_any``, abc pdr, two free clocks
     - ``amp_csr`` with the synchronizer model ``dv/formal/amp_cdc_sync.sv`` (2 or 3 edges per
       change, free per instance and change) and the register file's crossing side
       ``dv/formal/amp_csr_regfile.sv`` (takes only while its half runs, answers after any
       latency with a free code and read data bit 0, none once its half was reset); both
       resets first, then one ``core_rst_ni`` alone (``core1``) or one ``reg_rst_ni`` alone
       (``reg1``) once the crossing has run, or both free (``any``) within the register unit
       page's limit on a new reset during the reset handshake; AXI4-Lite inputs free
     - ``rsp_channel``, ``rsp_answer`` (an access's response is SLVERR with RDATA 0 or the
       register file's answer to it), ``rsp_cut`` (SLVERR with RDATA 0 when ``core_rst_ni``
       came before the answer), ``take_issued``, ``take_once`` (ghost access numbers)
     - ``amp_csr_xing_chk`` (``dv/sva/csr``): every top-level test (``tb_reset_one_domain``,
       ``tb_reset_ratio``, ``tb_reset_traffic``)
   * - ``rdma_idfree``, k-induction depth 3
     - ``amp_rdma_idfree``, 3 ports, 6 IDs, minimums 1, 2, 0, caps 3, 3, 2 (pool 3);
       allocation only with a credit and an offered ID, release only of an ID the port holds
       (twins ``a_alloc_free_id``, ``a_alloc_credit``, ``a_free_owned``)
     - ``lowest_free``, ``credit_rule`` (the read DMA page's rule on a ghost owner of every
       ID), ``within_cap`` (``a_credit_range``), ``shared_within_pool``,
       ``credit_finds_id``; ``state_map`` (``a_map_ghost``), ``state_counts`` (in part:
       ``a_shared_is_sum_above_min`` on the RTL's counts, the ghost's counts through
       ``a_credit_rule``)
     - ``amp_rdma_idfree_sva`` (``dv/sva/rdma``): ``dv/tests/units/rdma``
       (``tb_rdma_credit``, ``tb_rdma_abort``, ``tb_rdma_random``) and every top-level test
   * - ``qm_wrr_arb_n4``, ``_n5``, k-induction depth 3
     - ``amp_qm_wrr_arb``, 4 and 5 queues; requests, busy queues, classes, weights and uses
       (queue, credits, class) free
     - ``ref_grant`` (grant, index and credit equal a reference of the register map's
       "Queue QoS" rule, whose pointer only a use moves), ``onehot``, ``grant_requester``,
       ``grant_class``, ``grant_cls``, ``grant_credit``, ``credit_max``; ``ptr_hold`` (a
       class's pointer changes only after a use of that class), ``ptr_use`` (then to the
       queues after the used one), ``reload`` (exactly when the winning class requests and no
       requesting or busy queue of it has credit); ``state_credit``, ``state_class``,
       ``state_mask``
     - ``amp_qm_wrr_arb_chk`` (``dv/sva/qm``, both instances; ``a_ptr_hold0``/``1`` and
       ``a_ptr_use`` for ``ptr_hold``, ``ptr_use``), with ``a_held_busy`` of
       ``amp_qm_dispatch_chk`` (a requesting queue held out of the dispatch pick is busy):
       ``tb_queue_qos_dispatch``, ``tb_queue_qos_class``, ``tb_queue_qos_wrr`` and every
       top-level test
   * - ``wdma_sts``, k-induction depth 8
     - ``amp_wdma_sts``, 4 slots, 2-bit burst counts; opens only with a free slot, burst and
       close events only on an open stream, B responses only for a pending burst (existing
       twins ``a_alloc_free_slot``, ``a_inc_used_open``, ``a_close_used``,
       ``a_dec_pending``, ``a_inc_no_overflow``)
     - ``slot_avail``, ``sts_valid`` (exactly when the oldest stream is closed with no burst
       pending), ``sts_fields``, ``sts_hold`` (``a_sts_stable``); ``state``
     - ``amp_wdma_sts_sva`` (``dv/sva/wdma``): ``dv/tests/units/wdma`` and every top-level
       test (``tb_cmpl_pipelined``)
   * - ``enc_credit``, k-induction depth 10
     - ``amp_enc_tbl`` (the encoder side of the table credit), N_TOK 4; the token buffer's
       credit (``a_req_credit``, ``a_credit_max`` of
       ``amp_tokbuf_htb_chk``), the builder's result order (``amp_htb_chk``) and the
       encoder's token-port hold (``a_release_after_end``) assumed
     - ``res_taken``, ``tbl_taken``, ``hdr_taken`` (``amp_tokbuf_htb_chk``),
       ``halves_pending``, ``queue_pending`` (``amp_tokbuf_credit_chk``), ``alloc_held``,
       ``typeq_held`` (``amp_enc_htb_chk``)
     - ``amp_tokbuf_credit_chk`` (``dv/sva/tokbuf``, bound at ``amp_top``): every
       compress test, ``tb_compress_table_credit``, ``tb_compress_table_credit_hold``
   * - ``tokbuf_credit``, k-induction depth 4
     - ``amp_tokbuf`` (the token buffer side of the table credit), N_TOK 4, DEPTH 256, the
       whole unit with its inputs free; a release only with U > 0 (``a_release_of_result``)
     - ``credit_max`` (U at most 2), ``req_credit`` (a request only while U < 2),
       ``req_stable`` (held with its payload until taken); ``state_counter``, ``state_rq``
     - ``amp_tokbuf_htb_chk`` (``dv/sva/tokbuf``): ``a_credit_max``, ``a_req_credit``,
       ``a_req_stable``; every compress test

Measured by ``make formal`` alone on an 8-core machine (load average under 10): 15 of 15
proved, 1.6 to 42.4 s per proof but the register crossing's ``csr_xing_core1``, ``_reg1`` and
``_any``, 252 to 254 s each. Each proof runs under a wall-clock guard of 1,800 s (a proof not
decided within it fails), as the crossing's proofs run beside the tests in ``make ci``. Evidence that each proof can fail: ``run_formal.py BUILD
--faults`` applies each line of ``dv/formal/faults.txt`` (one deliberate fault per block) to a
copy of the RTL file under the build folder and expects its proof to fail (the failing property
is printed where the engine names it); in the last run (load average about 55, under the former
600 s guard) 8 of 10 did, and the faults of ``tokbuf_credit`` and ``csr_xing_core1`` timed out
(the latter, run alone, failed ``f_rsp_answer`` in 543 s).

Not proved formally (no proof was attempted): the encoder's token-port hold (``amp_enc``, whose
sequencer, packer and RAMs were judged too large for these engines; ``enc_credit`` assumes it
and ``a_release_after_end`` checks it in simulation) and the queue manager's completion ring
order (its candidate rule lives in the descriptor cache and the completion engine, 1,086 lines
with RAMs; only the SVA of ``amp_qm_order_chk`` runs).

Coverage
--------

``make coverage`` runs every test of ``make test`` on coverage builds (``AMP_COVERAGE=1`` in
the two runners, ``dv/coverage/coverage_opt.py``: Verilator ``--coverage-line
--coverage-user``, models in ``COV_BUILD``, default ``build/coverage``; each simulation writes
its own data file, and one that leaves none fails its test), then ``dv/coverage/cov_report.py``
merges the data files with ``verilator_coverage`` and checks them:

- the data against the test list (``pytest --collect-only dv``): every simulation test of the
  list has its data file, no data file belongs to a test outside the list or is older than the
  model it ran on; the data of a test that did not pass (its cocotb results file shows a
  failure, as the known-issues list's expected failures do) is left out of the merge and listed;
- line and branch coverage counted over ``rtl/`` only (test benches, bound checkers and
  Verilator's library are not counted), every instance of a module and both configurations
  together; branches are Verilator's branch points (each arm of an ``if``/``else`` and of a
  conditional operator), lines the source lines its line and branch points list, a line
  covered only when every point that lists it was hit; at least 90 % of each;
- the exclusions of ``dv/coverage/exclusions.txt``, one per line with its reason and the text
  of the excluded source line (an exclusion that matches nothing or whose line moved fails);
- every cover property (reported as ``<module>.<label>``) and every covergroup bin (reported as
  ``<covergroup>::<covergroup>.<coverpoint>.<bin>``) of the checkers, each hit or missed by name.

``make coverage COV_TESTS=reuse`` runs no test: it reports the data that an instrumented test
run left in the same ``COV_BUILD`` (``AMP_COVERAGE=1 make test``, the same test list, every test
self-checking with its assertions on), so that CI pays for the tests once. A module file of
``rtl/`` that no build compiles fails as without data unless an exclusion of kind ``file`` gives
its reason; a module without procedural code (continuous assignments and instances only, which
Verilator gives no points), instantiated by a file with data, is listed instead.

It prints a per-unit table and the cover points, writes the uncovered lines and branch points
to ``COV_BUILD/holes.txt`` and annotated sources to ``COV_BUILD/annotated/``, and fails on a
figure under 90 %, a missed cover point, a failed test, a missing or unparsed data file or a
failed merge. The cover points named in the tables above are those of the bound checkers; the
covergroups of the test plan's value lists (``cg_qm_record``, ``cg_qm_compress_job``,
``cg_qm_inflate_job``, ``cg_ilane_block``, ``cg_ilane_gzip_flags``, ``cg_ilane_copy``,
``cg_enc_match``, ``cg_dbg_read``, ``cg_dbg_trigger``, ``cg_dbg_step``) are in the
``amp_<unit>_cov`` modules of ``dv/sva/<unit>/``.

Measured: ``make coverage`` has not run end to end in this tree, and none of the figures below
is the target's figure. On a machine shared with other builds (load average 20 to 38 on 8
cores), with two make jobs per model (``AMP_BUILD_JOBS=2``): the bring-up top-level coverage
model took 40.4 minutes of wall time and 17.6 minutes of CPU time (Verilator 50 s; 53.0 MB of
C++ in 135 files, against 38.8 MB in 121 files for the plain model); the server coverage model
(134.8 MB of C++ in 206 files) had compiled 30 of its files when it was stopped after 113
minutes. Compile CPU time of single generated files of the server model:
a 1.6 MB file of run-time code 20.0 s at Verilator's default ``-Os``, 12.8 s at ``-O1``, 9.3 s
at ``-O0``; a 3.3 MB file of construction code (``-O0`` by default) 17.2 s, and more than 114 s
at ``-O1`` (stopped), so a ``-CFLAGS -O1`` over every file costs more than ``-O1`` saves on the
run-time files. Run time, bring-up, one test at a time, CPU time of the test and its simulation,
plain model against coverage model: ``tb_inflate_zlib`` 17.1 s and 23.4 s (1.37 times),
``tb_compress_basic`` 37.5 s and 54.4 s (1.45 times).

On that bring-up model 61 of the 81 top-level tests ran instrumented and passed
(``AMP_COVERAGE=1``, ``pytest -n 2``; not run: ``tb_compress_best_mix``, ``_conveyor``,
``_large``, ``_prime_edge``, ``_random``, ``_rate``, ``_size``, ``_split``, ``_split_24``,
``_split_err``, ``_table_credit``, ``_table_credit_hold``, ``_throughput``,
``_throughput_fixed``, ``_timing``, ``_unsupported``, ``tb_inflate_dynblock``, ``_dynerr``,
``_errors``, ``tb_queue_qos_wrr``), with 29 unit bench tests (the inflate lane's 20 bring-up
tests, 9 of the table builder's on both configurations). ``cov_report.py`` on those 90 data
files: lines 8,598 of 8,786 (97.86 %), branches 3,158 of 3,240 (97.47 %); per unit, lines and
branches: common 98.15 % and 98.21 %, csr 92.34 % and 97.12 %, dbg 97.50 % and 97.56 %, enc
97.53 % and 94.85 %, htb 99.68 % and 99.60 %, ilane 97.98 % and 97.09 %, mlane 98.29 % and 97.52
%, qm 99.16 % and 98.89 %, rdma 93.92 % and 95.56 %, seg 97.09 % and 95.68 %, tokbuf 100 % and
100 %, top 89.87 % and 100 %, wdma 100 % and 100 %; 215 of 232 cover points hit. The target
fails on that data: 208 tests of the list without data (the whole server configuration among
them), one module file without data (``amp_seg_pack``, instantiated on server only) and 17 cover
points missed (among them ``cg_enc_match`` ``d_max``, a server-only distance, and the
inflate-job format and stream bins of ``cg_qm_inflate_job``, missed although ``tb_inflate_gzip``
and ``tb_inflate_zlib`` ran: the group samples combinational signals at the clock edge; not yet
analysed further).

Mutants
-------

``make mutants`` (``dv/mutants/run_mutants.py``) runs the rows of ``dv/mutants/mutants.csv``:
deliberate test bugs, each one line of RTL (old text, new text), applied only to copies of the
tree under ``build/mutants/`` and never a switch in the product. Each row's test runs in the
row's configuration, on the unit bench where the line's unit has one (``rdma``, ``wdma``,
``mlane``, ``htb``, ``ilane``), else at the top level, in the bring-up configuration (the
smallest that has each line). A mutant counts as killed only when its test fails on a simulator
that was built: a check, a bound assertion or the testbench's cycle watchdog. A build error, a
wall-clock time-out, a survivor, a row whose old text is not on its line, a test that is not
found, a run in which the fault was not switched on, or a test that fails with no fault (the
baseline) fails the target; a row may be waived with its reason in the table (at most two).
``make mutants MUTANT_ARGS=--check`` only checks that every row's old text is on its line (after
a change moves lines, the rows' line numbers are set again by hand).

Mutant schema: the rows of one bench and configuration are applied to one copy together, each
line rewritten so that the row's fault is chosen at run time and the original text is kept
otherwise: an assignment ``lhs = rhs_old;`` becomes ``lhs = (sel == K) ? (rhs_new) :
(rhs_old);`` and a condition ``if (c_old) begin`` becomes ``if ((sel == K) ? (c_new) :
(c_old)) begin`` (``end else begin`` is read as ``if (1'b1)``). Both operands keep the context
of the original expression, so with ``sel == K`` the copy computes what the one-line mutant
computes and otherwise what the product computes. ``sel`` is a variable of each changed module
in the copy, read at time 0 from a file in the simulation's working folder; the module prints
the selected row, and a mutant run without that line fails. One simulator is built per bench and
configuration (the baseline runs on it with no fault); each run gets a build folder of its own
with a hard link to that simulator. A row that is not an assignment or a condition line, or
that edits files outside ``rtl/`` (``m31``), gets a copy and a build of its own, as every row
does with ``--per-copy``. The builds use the benches' own optimization settings. Verilator's
object cache (ccache) does not help a copy per mutant: Verilator inlines the whole design into
one class, whose header a one-line change alters (``m01`` removes a variable from
``Vtop___024root.h``; 22 generated files differed), and every one of the 121 generated C++
files includes that header through the precompiled header, so all of them compile again; the
copies' absolute paths also appear in the generated code of the assertions.

Draw: ``dv/mutants/candidates.py`` lists every one-line logic statement of ``rtl/**/*.sv``
(assignments and conditions; not comments, declarations, reset and generate conditions,
parameter checks or statements over several lines) with its class, and the list was shuffled
once by ``shuf`` with the seeded random source recorded in the table's header. The table takes,
in shuffled order, the first 15 lines of each class: *control* (conditions, and assignments to
state, valid/ready, counters, credits, grants, enables, pointers and FSM flags, by the name
rule in ``candidates.py``) and *data* (every other assignment). Two lines were redrawn by the
same walk, as the header records. Row ``m31`` removes the table credit (token
buffer request gate) and runs ``tb_compress_table_credit_hold``, whose cycle bound must end the
run; the credit's own bound checkers are left out of that copy (they would stop the run at the
first third request).

Status: the whole target has not been run end to end in one invocation. It was run in parts by this
runner on bring-up, on a machine shared with other builds (load average 30 to 39 on 8 cores), two
simulations at once (``PYTEST_JOBS=2``, ``AMP_BUILD_JOBS=2``): the five unit schemas and ``m31`` in
one run, the top-level schema in another (``--reuse``, its simulator built by a run that was stopped
once the build was done), and two rows against further tests (``--tests``). Builds: top-level schema
(17 rows) about 37 minutes of wall time at that load, the unit schemas 137 to 661 s each with their
first baseline, ``m31``'s copy 2,306 s with its run; mutant runs on a schema took 7 to 168 s each at
the top level (``m14`` 1,108 s) and 13 to 1,422 s on the unit benches. The aim of about 10 minutes
for the whole table on 8 free cores is not shown: the run's wall and CPU time on a free machine are
not measured. Results (``result`` column): 28 killed, among them ``m14`` by its test's wait bound
(no record 1,000,000 cycles into the wait, 1,108 s), ``m31`` by the test's cycle bound (no record
100,000 cycles after the release), ``m09`` by ``tb_mut_fetch_tail`` (the fetch checker's
``a_issue_size``; ``tb_nop_single`` and ``tb_nop_multi`` give the queue a QoS credit of 1, under
which the fault cannot show) and ``m05`` by ``tb_mut_abort_waiting`` (no ABORTED record for a job
aborted while it waited for a lane); ``m02`` survived ``tb_mut_done_hold`` and stays waived with its
reason; ``m27`` survived ``tb_compress_basic``, ``tb_cmpl_pipelined``, ``tb_compress_dynamic``,
``tb_compress_random`` and ``tb_compress_htb_contend`` (its fault needs a checksum beat valid before
the encoder takes the segment, which only a lane's second context, used by split jobs, can give) and
has no test yet, so the target fails; ``m21`` (``tb_compress_split``) had run 20 minutes without
ending when this page was written (``not run`` in the table). The baselines of the unit benches'
tests and of ``tb_queue_order``, ``tb_nop_single``, ``tb_regs_basic``, ``tb_dbg_read_range``,
``tb_compress_basic``, ``tb_compress_overflow``, ``tb_queue_abort``, ``tb_mut_fetch_tail``,
``tb_mut_done_hold`` and ``tb_mut_abort_waiting`` passed on their schema simulators; the other
top-level baselines (``tb_compress_latency_dyn``, ``tb_inflate_stateful``,
``tb_compress_compaction``, ``tb_compress_split``, ``tb_queue_qos_wrr``) were not run on the schema.
The three new tests pass on bring-up and were not run on server.

Not covered yet
---------------

- Test-plan cover points written only as test-level conditions (marked "asserted": the test
  fails when the case is not reached) and not as a cover property or covergroup: ring wraps,
  ring sizes, doorbell sizes, three queues backlogged, the class-0 flood, doorbells during a
  drain, records in flight, each conveyor threshold's segment count (``c_fourth``, ``c_max``,
  ``c_seg_max`` cover part of it), memory timings, unlimited tree depth above 15, capacities
  0, 1, one short and exact, the compression window distance on bring-up (4 KiB), and the
  match-lane and token-buffer rows (their checkers are ``dv/sva/mlane`` and
  ``dv/sva/tokbuf``).
