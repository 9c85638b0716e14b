Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

- Next release (requirements, "Next release"):

  - Zstandard frame decompression: specified (formats page, "LZ4 and Zstandard jobs" and
    "Zstandard errors and offsets"; error codes 0x60 to 0x6B, check 13) with a reference
    decoder in the model (``dv/model/ampmodel/zstd.py``, XXH64, self-tests against the
    ``zstandard`` package); no RTL: every Zstandard job ends at validation with
    ``BAD_FORMAT``.
  - LZ4 compression: specified (compression page, "LZ4 compression") with the model's
    compressor (``dv/model/ampmodel/lz4.py``, self-tests against the ``lz4`` package); no RTL:
    an LZ4 COMPRESS job ends with ``BAD_FORMAT``.
  - Far history (inflate lane page, "Far history"; write DMA page, durable offset): specified,
    not built. LZ4 decompression is built (inflate lane page, "LZ4 decoder") with on-chip
    history only: a match with an offset above 32,768 that stays within the output ends its job
    with ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` (lz4 blocks of inputs above 32 KiB usually have
    such matches). The read DMA page's credit table gives the far-history port's row and why it
    does not fit bring-up's 8 reads outstanding as it stands.
  - Software-supplied Huffman tables and compress-and-verify: not built. Preset dictionaries
    are built in both directions (formats page, "Preset dictionaries"); the high-ratio level
    (``level = best``) is built and its size target is missed (below).
- Idle-lane clock gates (architecture, "RAMs and technology wrappers"): ``amp_clkgate`` has no
  instance in either configuration and ``test_en_i`` drives only an event bit (integration
  page).

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory (``tb_compress_throughput``, server, ``make test``): 24.30 B/cycle (21,574 cycles from
  doorbell to record, 1,540 of them after the last search input; 524,608 source bytes read
  against the forwarding rule's 524,288, the five 8 KiB primes forwarded). This is the
  first attempt at the conveyor's second design (architecture, "Multi-lane output placement and
  the segment conveyor"): the block taper (compression page, "Blocks": zones of 8, 16 and 24 KiB
  counted back from each segment's end, then 32 KiB), the new six-segment weights
  (compression page, "Segment split"), prime forwarding (segment unit page, *Prime
  forwarding*), ``2 x NUM_CLANES`` job slots and ``lanes`` as a lane limit are built; the table
  builder's 400-cycle budget is not met (below). Before: 22.92 (former split, no taper, no
  forwarding), 21.24 before the segment conveyor. The conveyor's block-level timing model,
  calibrated on three measured runs within 0.4 % (segment unit page, "Throughput and the
  segment conveyor"), rates the specified rules at 24.82 B/cycle, not the 28 the architecture
  asks of the model: the lanes' own work (search at 8 B/cycle, primes at 16) with the first
  data and an 8 KiB last block bounds six segments at 28.18 and eight at 27.80, and segments
  that must end in order leave lanes idle at the end; the architecture's own budget (500 +
  17,000 + 1,200 cycles) rates 28.04 with no imbalance at all. Levers outside the split and the
  taper: a segment's size taken from its last block's table cost, priming faster than 16
  B/cycle, a faster write port. Forwarding is worth about 0.27 B/cycle in the model; which
  boundaries the built design forwards on this job is not counted (no counter or event).
- Table builder latency: the architecture's budget is 400 cycles from request to the end of the
  result for full alphabets, under ``huff = dynamic`` and ``huff = auto`` (architecture,
  decision 2). Measured (unit ``tb_htb_rate``): ``huff = dynamic`` 757 cycles worst on server
  and 764 on bring-up (818 and 852 before the header was packed while the table is sent and the
  cost stage ran for every request), ``huff = auto`` ending dynamic 890 on bring-up (922
  before); the rate, 426.0 and 426.1 cycles per table, meets the 512 budget. The budget cannot
  be met behind the present result port (one ``tbl`` beat per cycle, 316 of them, then the
  header) with a tree of one merge per cycle: the table builder page, "Latency budget", gives
  the figures and the structure that fits (four entries per ``tbl`` beat, a change of
  ``amp_htb_if``, the encoder's table loader and the unit bench's encoder agent; two tree
  merges per cycle; eight counters per cycle into the sorter). None of it is built. The
  builder's area after this change is not measured (no synthesis run).
- 500 MHz on ASAP7 (``make synth``): no whole-design figure. A whole synthesis of the bring-up
  configuration (``AMP_CONFIG=bringup syn/run_synth.sh``) was started and stopped after 88
  minutes, still in ABC on the table builder's priority queue, when the machine's free memory
  fell under 1 GB with other builds beside it (6.5 GB of Yosys); the earlier whole server runs
  were stopped by a memory guard or the out-of-memory killer. Unit by unit (synthesis page,
  "Unit runs"), setup at the slow corner before placement, raw / buffered:

  - the inflate lane fails in the buffered view (commit 0ceb6ea, LZ4 parser included): raw
    +19.1 ps with no failing end point, buffered -138.8 ps on 48 end points, all the window head
    ``u_bitrd/head_q`` to itself through the symbol loop's table read, selection and
    consumption and the window's late shift. The next cut (window heads pre-shifted for each
    candidate offset, one-hot selected) is on the inflate lane page; not built.
  - under the present port constraints (minimum and maximum delays, driving cell, input slew and
    output load on every port; synthesis page, "Constraints") the register unit (+1,092.4 ps), the
    read DMA (+301.6 / +135.8 ps), the write DMA (+875.4 / +772.9 ps), the segment unit with its
    prime buffer and slots (+333.0 / +187.8 ps), the debug unit (+651.1 / +415.7 ps) and the table
    builder with this release's back end (+524.2 / +455.4 ps) meet it; the token buffer with its
    packed RAM meets it in the buffered view (+750.8 ps) and fails the raw one on 672 end points
    (-1,251.5 ps), all one unbuffered read-address net with 96 macro loads that placement buffers.
    The match lane (its run stopped for memory), the encoder and the queue manager were not re-run;
    their figures are of the earlier port constraints: match lane +767.7 / +676.5 ps, encoder
    +436.2 / +523.8 ps, queue manager +248.5 / +81.0 ps. The encoder's and queue manager's mends of
    this tree (the token-port gate, the QoS pointer at the grant's use and the fetch cancel) are
    not synthesized.
- Level best, output size on the 512 KiB mix (lanes 4, prime 8K, huff dynamic): 268,417 bytes,
  108.6 % of zlib level 6 (247,210), against at most 105 % of level 6 (``tb_compress_best_mix``,
  server, ``make test``). The model of the specified rule gives the same bytes, so the gap is
  the rule, not the RTL.
- Level best on bring-up at the top level: 0.66 to 1.00 input B/cycle per segment
  (``tb_compress_best_mix``, bring-up, printed, before this release's split and taper), against
  1 B/cycle per lane; the lane alone runs at 1.000 (unit ``tb_mlane_best_rate``). Not analysed.
- LZ4 decompression, at least 6 output bytes per cycle per inflate lane with both lanes busy on the
  512 KiB mix (architecture, "Performance budgets"): not measured, as that mix's lz4 block has
  matches past 32 KiB (far history is not built; ``tb_lz4_far`` fails). On 32 KiB jobs
  ``tb_lz4_inflate`` prints the rate (server 5.65 output B/cycle per lane with both lanes busy;
  bring-up 2.69, one lane, bound there by 8 reads outstanding). The construction's limit on this
  mix: its lz4 sequences average 11.8 output bytes, and the lane takes two commands (a literal run
  and a copy) per sequence through a command FIFO of one push per cycle into a copy engine of one
  command per cycle, so about 5.9 B/cycle at best; meeting 6 needs a literal run and a short copy in
  one copy-engine beat.
- ``.ci/run`` within half an hour with all six targets (requirements, "Verification and sign-off"):
  not shown, as CI does not call ``make coverage`` or ``make mutants`` (below, "Sign-off checks not
  run"). What it calls (lint, elab, test and formal side by side) took 19 min 9 s on a clean clone
  of this tree (CI=true, empty HOME) on an 8-core machine that ran nothing else, and 21 min 49 s in
  another run: ``make test`` 19 min 7 s (750 passed, 10 expected failures), of which the server
  model's build took 8.5 minutes (from the times of its build folder) while the workers whose first
  tests are server tests waited; ``make formal`` 15 of 15 (the register crossing's three proofs 184
  to 286 s beside the tests); lint and elab clean. The longest tests: ``tb_compress_conveyor``,
  ``tb_queue_qos_wrr``, ``tb_compress_large``, ``tb_compress_best_mix`` and
  ``tb_queue_qos_dispatch`` on server (522 to 710 s each). 133 CPU-minutes of user time: a 2-core
  machine would need at least 67 minutes (an estimate, not measured). The same tests took 46 minutes
  on an earlier 8-core machine (the server build 19 minutes, about 300 CPU-minutes), so the margin
  to half an hour depends on the machine. Not tried: splitting the generated functions
  (``--output-split-cfuncs``) so that the server build compiles in parallel, and running unit
  benches while the server model builds.

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 24.30 B/cycle against 27 (above).
- ``tb_htb_rate`` (both configurations): it asserts the builder's budget of 400 cycles from
  request to the end of the result (full alphabets, ``huff = dynamic`` and ``auto``) and 512
  cycles per table sustained; this builder ends its result 757 (server) and 764 (bring-up)
  cycles after the request under ``huff = dynamic`` (above).
- ``tb_compress_conveyor`` (both configurations): its forwarding round checks each split job's
  source reads against ``N`` plus the prime parts that the specified rule does not forward (segment
  unit page, *Prime forwarding*: every later segment's last 8 KiB of prime read once). The design
  forwards a boundary only when the later segment starts its stream while the earlier segment's tail
  is still undecided, and otherwise reads the tail twice; on bring-up (two lanes) its four-segment
  ``lanes = 2`` job of 172,706 bytes reads 176,914 bytes, one 4,096-byte prime again. Its other
  rounds (thresholds, read error, abort, capacity, read error and abort in a forwarded range, the
  lane limit) pass. On server the same round fails on two jobs: an incompressible ``lanes = 2`` job
  of 180,949 bytes reads 370,666, because its stored blocks re-read their source through the encoder
  (encoder page), which the specified read count leaves out (the count is to be corrected on the
  segment unit page), and a prime-32K text job of 230,248 bytes reads 312,520 against 303,976, one
  boundary's 8 KiB read again as on bring-up.
- ``tb_compress_table_credit_hold`` (server): its server construction does not fit this
  release. Its tuned stop of segment 2 was measured on the former block cut (the model's block
  8 of that segment now ends at bit 1,035,372, outside the encoder's stop window 1,050,130 ..
  1,050,258 that its ``TUNE`` was measured for), and its 840 KiB ``lanes = 2`` job of four
  segments runs on at most two lanes at once under the lane limit, so the wait for all four
  lanes to stall with W held cannot be met. It needs two ``lanes = 2`` jobs at once, or a
  ``lanes = 4`` job long enough that each of its first four segments overfills its lane, with
  the tuned stop measured again. On bring-up (a 64 KiB ``lanes = 2`` job of two segments on
  the two lanes) it passes; with the token buffer's request gate removed in a copy of the RTL
  (``make mutants``, row m31, bring-up) its cycle watchdog fires. The credit it guards is also
  proved (``make formal``, ``tokbuf_credit`` and ``enc_credit``).
- ``tb_queue_order`` (bring-up): a regression of this release: it passed before. Its
  construction needs a short job's writes to be durable before a long job's last data write
  (short job 0.2 durable at 10,451,000 ps, after the long job's last data write at 9,597,000
  ps), which the scheduler's timing of this release (``2 x NUM_CLANES`` job slots, the lane
  limit, the block taper) no longer gives on bring-up, so the test stops at its construction
  check and the per-queue order it checks is not exercised there; the construction is to be
  rebuilt. The scoreboard still checks record order at the AXI port in every other top-level
  test.
- ``tb_compress_best_mix`` (server): level best's output is 108.6 % of zlib level 6's against at
  most 105 % (above).
- ``tb_lz4_far`` (both configurations): far history is not built, so the first LZ4 match past
  32 KiB within the output ends its job with ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` instead of
  the data (above).

Sign-off checks not run
-----------------------

``make formal`` (SymbiYosys, ``dv/formal``; test plan, "Formal proofs") runs fifteen proofs in CI:
twelve of small control blocks, each property with a concurrent twin in the bound checkers, and
three of the register crossing. The other sign-off targets exist but have not passed, so CI does
not call them:

- ``make coverage`` (test plan, "Coverage") has not run end to end. The server coverage model
  (134.8 MB of generated C++, against 38.8 MB for the plain bring-up model) had 30 of its 206
  files compiled after 113 minutes on a machine shared with other builds (load average 20 to
  38), so there is no server data. On bring-up, 61 of its 81 top-level tests and 29 unit tests
  ran on coverage builds (all passed): lines 97.86 %, branches 97.47 % over ``rtl/``, 215 of 232
  cover points hit; not the target's figure, and the report fails on that data (the other tests
  without data, ``amp_seg_pack`` built on server only, 17 cover points missed). A coverage run
  took 1.37 to 1.45 times the CPU time of a plain run (two bring-up tests). The target can
  report the data of an instrumented ``make test`` (``COV_TESTS=reuse``) so that CI would run
  the tests once; CI does not call it while it fails. Known holes: the cycle counter's high
  half (2^32 cycles), ``amp_top``'s ``len_bin`` body counted 0 by Verilator although
  ``tb_dbg_counters`` checks its bins, and ``cg_qm_inflate_job``'s format and stream bins, missed
  although inflate jobs of every format ran (the group samples combinational signals; not
  analysed).
- ``make mutants`` (test plan, "Mutants"; 30 faults drawn once with ``shuf`` and the table
  credit's removal as a 31st) has not run in one invocation. Its runner now builds one copy and
  one simulator per bench and configuration with every row's fault selectable at run time in
  that copy (the product is not changed), and checks that each row's old text is on its line
  (``--check``). Run in parts on bring-up at a load average of 30 to 39: 28 of 31 killed (m05 by
  the new ``tb_mut_abort_waiting``, m09 by ``tb_mut_fetch_tail``), m02 waived with its reason,
  m27 (the lane counting the checksum handshake without the encoder's ready) survives five
  compress tests with no test yet, m21 (``tb_compress_split``) did not finish in 20 minutes, and
  m18 was killed on its line's earlier text and not run on the line as the decoder now has it.
  The top-level schema build took about 37 minutes at that load; the aim of about 10 minutes
  for the table is not shown.
- ``make pnr`` (synthesis page, "Layout"): under the present port constraints no unit is laid out.
  The register unit (``make pnr PNR_UNITS=csr``, two attempts) fails hold after the clock tree on
  152 end points, the boundary registers of its input ports (worst -147.5 ps, total -21,307.4 ps at
  the two corners): an input's minimum delay is 0 at the ideal edge of its clock, while the
  register's clock comes through the clock tree. The flow's repair inserted 616 hold buffers and
  stopped at its buffer limit at -88.8 ps (RSZ-0060), which ends the flow; the second attempt, with
  that repair off to see the figures further on, routed the unit (2,761 cells, 0 DRC, 0 unrouted
  nets) with WC +906.6 / -136.6 ps and BC +1,054.4 / -72.7 ps setup / hold, the same 152 input end
  points failing hold. Not mended: the hold margin at an input wants delay cells the flow's limit
  does not allow, or a minimum input delay that includes the sending flop's clock latency, which is
  not chosen here. Under the earlier port constraints (one 40 % delay on every port, so that no hold
  check at a port could fail) the register unit was routed with no DRC violation, no unrouted net
  and positive setup and hold slack at both corners (2,736 cells, 44 % utilisation, WC +904.9 /
  +64.9 ps, BC +1,054.2 / +30.7 ps setup / hold). The queue manager's run (61,866 cells) was stopped
  in detailed placement for time and the other units were not started. The fast-corner library has
  about 28 timing arcs the slow-corner one lacks (OpenSTA warning STA-1111); their timing at the
  fast corner was not examined.
- The netlist tests (the bring-up netlist through one top-level test, and leaving reset from X
  in Icarus) are not built: no whole bring-up synthesis has finished (the one started was stopped
  for memory, above). The simulation models of the
  RAM macros exist (``dv/netlist``) and agree with the behavioural wrappers
  (``dv/netlist/run_ram_check.sh``, run by hand).

``make synth`` exists and was run unit by unit as the synthesis page records; it is not part of
CI.

Weaknesses
----------

- Output compaction uses a per-segment provisional region computed from a proven bound of a
  segment's output and the room the capacity leaves, with provisional bytes only below a lower
  bound of the job's output size (output placement page), not the architecture's ``dst + k x
  cap / N`` region, which would never apply to a capacity close to the output size. Where no
  room is left the lane waits, as before. A read error during a read-back is reported as an
  AXI write error; bytes held in a holding buffer when a job is stopped are still written.
- The table credit (two requests per lane, table builder page) removes a deadlock found by
  reasoning. ``tb_compress_table_credit_hold`` builds the case on bring-up (every lane held with
  two closed blocks in its token buffer and both table halves held, the narrow state on one
  lane; not on every lane) and passes there; on server its construction does not fit this
  release's block taper and lane limit (failing tests, above). Its three credit properties of
  the page (halves plus pending requests, type-queue level plus pending requests, the
  token-port hold after an end-of-block beat) are bound (``amp_tokbuf_credit_chk``) and, with
  the encoder side, proved on small parameters.
- Formal (``make formal``): the encoder's token-port hold, the queue manager's completion ring
  order, the inflate lane's read order (``amp_ilane_rdord_chk``: it lives in the lane's job control,
  which has no block small enough to prove alone) and the read DMA's rule that an idle port holds no
  credit (``amp_rdma_idle_sva``: it spans the return control and the credit counters) are not proved
  (SVA only); the encoder-credit proof assumes the hold and the builder's result order; the
  handshake cell's own proof (``cdc_handshake``) takes ideal synchronizers and one joint reset, and
  the register crossing's proof (``csr_xing``) replaces the register file by a model of its crossing
  side written from the register unit page (its conformance is checked by the SVA twins in
  simulation only), varies read data bit 0 only, and excludes a new reset during the reset handshake
  (below); every proof uses small parameters (the server sizes are checked by the SVA twins in
  simulation only); six harness invariants have no SVA twin; the new SVA twins have not been shown
  to fail in simulation; the token buffer's request-gate fault is caught only with a base case of 16
  (its proof runs at depth 4).
- Segment conveyor: on empty lanes lane ``l`` runs segments ``l`` and ``l + NUM_CLANES`` of a
  job (the order the split makes them end in), even when another lane is idle by then; a stop of
  a lane's second segment takes effect when it becomes the lane's oldest; stops with two segments
  queued on a lane are exercised only by the top-level tests.
- Prime forwarding: a boundary whose writer starts its stream after its reader's deadline, or
  that finds no free prime-buffer entry, is read twice (the number of entries covers one job's
  conveyor on empty lanes; segment unit page). The unit exposes no count of forwarded or re-read
  bytes, so no test prints one. The buffer's own tests (forwarded ranges, a read error in a
  forwarded range, an abort with entries held) are not in this tree yet; of the existing
  top-level tests only the bring-up runs listed on the segment unit page ("Prime forwarding")
  were made on it, none on server, so the throughput target's figure with forwarding is not
  measured.
- Priming at 2W positions per cycle inserts at most one position per bank per prime window:
  about 38 % of the prime positions of text are dropped and counted (12,510 of 32,768 in
  ``tb_mlane_prime_rate``, server); the output size effect was below 0.1 % in a model estimate
  on 64 KiB segments (a script, not a test).
- The conveyor's timing model (``dv/model/timing``) has no holding-buffer cap, provisional writes
  or compaction, no table-builder contention between lanes and no block-sized output steps; its
  bring-up figures are optimistic.
- Table builder: the rank RAM has a four-bank copy for the cost scan and the frequency RAM a
  second reader; the 316-cell sort and tree array is the unit's largest logic (243,675 cells,
  48 % of its area) and takes about an hour of ABC in synthesis; one kept cell module, mapped
  once, would shorten that (not built).
- Token buffer: the histograms are flops (9,480 bits per lane), not RAM: every bin can change
  in every cycle (the unit page argues it).
- Encoder: a lane whose blocks are all stored runs at about 6 B/cycle (the source re-read),
  against 8; each literal/length code-table copy is 5 fake-RAM macros with 19 of 64 bits used.
  ``res_ready`` of the table credit depends on the type queue's pop without a register.
- Inflate lane: the symbol loop's tables (1,024 x 7 and 64 x 6 bits) are flops outside the RAM
  wrappers, read through 11 literal/length and 16 distance ports at once (about 126,000 cells:
  the lane is 322,228 cells in its last unit run); ``amp_ilane_dec.sv`` and ``amp_ilane.sv``
  (about 930 lines, mostly declarations and port maps) are past 600 lines in total;
  codes longer than 10 bits (literal/length) or 6 bits (distance) leave the one-step loop and
  cost 3 cycles each.
- Inflate lane: the history debug read (IHIST) of the partial row in the assembly register is
  not exercised by a test (``tb_dbg_reads`` ends on a row boundary), and copies at distances 48
  to 63 (bytes from both the rows and the recent-output register) have no cover point.
- Debug unit: read latencies of 65,536 cycles or more wrap; after a block step HALTED is held
  low for a fixed 4 cycles while the lanes' ``stopped`` falls; job trace write statuses are not
  checked; no unit bench. Its last unit run (263,765 cells) was before the event-bus mask: each
  counter's select and the bus register now take only the bus bits an event can drive
  (``EVT_USED``, from each event kind's amount width and instances), which halves the unit in a
  Yosys-only gate count (156,293 to 80,833 gates without the trace ring), not confirmed by a
  flow run; an event added to the bus counts 0 until its bits are in ``EVT_USED``, and no
  checker checks the mask.
- Read DMA: ``amp_top`` builds the descriptor fetch, context restore and compaction read-back
  ports without the gather walk (``PORT_GATHER``, about 7 % of the unit without the reorder
  buffer in a Yosys-only count; not confirmed by a flow run); a gather command to a port built
  without one (answered SLVERR) is not tested, and no checker asserts that those requesters
  never send one (their RTL ties ``cmd_gather`` to 0).
- Queue QoS: the dispatch pick over the 64-bit queue vector is one pipeline stage (prefix ORs),
  with the stage registers one-hot; in the unit run the dispatch arbiter is not among the 2,000
  worst end points (above +459.6 ps buffered). A queue that becomes eligible for fetch is granted
  one cycle later than before the registered eligibility, one queue fetches at most every fourth
  cycle, and a cache credit freed in a cycle reaches the fetch arbiter one cycle later (the
  registered start condition). The queue manager's least margin is +81.0 ps buffered, from the
  completion engine to the head pointers (48 levels).
  ``tb_queue_qos_wrr`` checks the dispatch shares of decompress jobs (inflate-lane port
  handshakes) over the longest run in which every queue had a cached job waiting, 30 and 31
  dispatches on server against the test's minimum of 28; compress dispatch shares are printed
  only (a grant cannot be timed from the compress port). ``tb_queue_qos_dispatch`` checks the
  order itself (dispatch and fetch, class 0 only) against the rule's model over the grants at
  which every queue was requesting, as judged from the queue manager page's latencies; a run's
  first grants are checked loosely (any starting credit state is allowed). The round-robin
  pointer moves at a grant's use, one cycle after the grant at dispatch and two at fetch: a
  queue that starts requesting in that window, between the pointer and the pending grant, can
  be granted ahead of that grant's successors (queue manager page). ``tb_queue_qos_class`` on
  bring-up: the first class-1 job took 3,190 cycles against the test's bound of 3,213.
- The queue manager's order checker (``amp_qm_order_chk``) binds internal signals of the
  descriptor cache and queue state; it relies on the write DMA returning statuses in open
  order, a rule of that unit's page. The scoreboard checks the same order at the AXI port in
  every top-level test (per queue each record's first AW after the previous record's last AW,
  every destination write issued before the record answered before the record's first AW);
  writes issued after the record's are not checked against it.
- Pipelined completions: the record and MSI engines take one record or MSI every 3 cycles
  (server), above the 16-entry cache's bound but not the port's maximum. With 16 record slots
  and 4 trace-write slots a flood of NOPs drops more job trace records than before (within the
  written drop rule).
- Level best: the checker ``amp_mlane_best_chk`` matches a window's record across its four
  passes by position and flags, not by its bytes, and none of its properties has been shown to
  fire; in ``tb_compress_best`` only 2 of 5 jobs on server (1 of 5 on bring-up) of its second
  register setting depend on the written lengths; the second coding of the rule in
  ``test_model_best`` was written by the model's author.
- Mutant m02 (the segment scheduler's done register losing a completion when three arrive in
  one cycle) is caught by no test: ``tb_mut_done_hold`` lines the three dones up through held
  write responses, but no round of it shows the coincidence. ``tb_mut_fetch_tail``,
  ``tb_mut_abort_waiting`` and ``tb_mut_done_hold`` were written on bring-up; their server runs
  are those of ``make test``. With the table credit's request
  gate removed, also removing the encoder's release wait changes the compressed output, so the
  31st row removes the request gate only.
- The soak (``tb_soak``) resets once per run (in its last round, followed by one clean round),
  places errors only on queues that are not aborted in that round and never on the stateful
  stream's queue, and never aborts the stateful queue; ``make test`` runs one seed on each
  configuration (two rounds, the second ending in the reset, and the clean round).
- Bring-up: a 4,096-token block cannot reach a code deeper than 15 bits (that needs a total
  weight of 4,180), so the length limit is exercised there only by the table builder's unit
  bench with synthetic histograms.
- Bring-up: split jobs run mostly one segment after another: a later segment waits once its
  16 KiB holding buffer fills, since its provisional bytes stay above the job's output bound.
- Storage (synthesis page, "Storage"): the token buffer's RAM has rows of eight tokens (three
  full 64-bit register-file columns, 96 macros per lane by the wrapper's rule instead of 256 at
  38 %; bring-up 32 instead of 64, its 96-bit rows in 128-bit tiles), counted from the
  wrapper's rule and not yet confirmed by a synthesis run; its write path adds a two-entry
  write queue (a fill stall of one cycle after a close that writes two rows when the next beat
  writes one). The write DMA port buffers (4,608 bits, just over the flop limit) use 11 % of 5
  macros each, the descriptor cache one eighth. The inflate history is now two RAMs of
  1,024 x 128 bits per lane: 32 macros by the wrapper's rule instead of 256, not confirmed by a
  synthesis run. The segment unit's holding buffer is eight groups of 512 words per lane, each
  with its own address registers (20 macros per address net), not synthesized. The read DMA's
  buffered margin is +204 ps over 43 logic levels (shared credit counter).
- The unit synthesis tops (``syn/amp_syn_<unit>.sv``) are linted by ``syn/lint_tops.sh``
  (slang, Verilator ``-Wall``, Verible), which ``make lint`` does not call, and only with the
  server parameter selection (their bring-up selection, ``AMP_BRINGUP``, was linted by hand).
- The simulation builds make public only the ports and nets of ``amp_top`` and its interface
  instances (``dv/tests/top/amp_top_public.vlt``) and the bench wrappers' signals
  (``dv/tests/units/common/unit_public.vlt``): a test that reads a signal deeper needs a line
  there.
- Bring-up: with 8 reads outstanding for eight read ports the descriptor fetch, the inflate
  lane's source read and its context read port have no reserved read credit and wait for the
  pool of 3 when it is busy (read DMA page, "Read credits and waits", which gives why no wait
  cycle results; the inflate lane's read order is checked by ``amp_ilane_rdord_chk`` in
  simulation, not proved). The next release's far-history read port has no room there as a
  port of its own (a ninth port for 8 IDs) and no reserved credit without lowering the feeders'
  cap below 4; the table names the two ways open.
- Preset dictionaries: a later segment's prime never reaches into the dictionary under the
  split rule (later segments start at or past the window), so that rule is covered only by the
  model's self-test with an explicit segment list; on bring-up a dictionary longer than the
  4 KiB window is primed whole (up to 4,096 cycles) though only its last 4 KiB can match; the
  dictionary's prime in a split job shares the checksum engine with the other lanes and its
  rate there is not measured; DICTID is checked by the top-level tests, not by a bound
  checker. Inflate: the history load runs at 16 B/cycle by construction (measured outside the
  suite only); the source is read only after the load (the lane's read order), so a dictionary
  job starts decoding one read latency later than with the two reads side by side, and a zlib
  one reads its first two bytes twice (once for FDICT, before the load); a first zlib job whose
  source ends before FLG carries no dictionary to the stream's next job, which then ends with
  ``DICT_MISSING`` (specified and tested); the Adler-32 accumulator of the load
  (``amp_ilane_adler``) has not been synthesized.
- The inflate lane's bit reader checker (``amp_ilane_bitrd_chk``) is the only check of the
  bits-present flags' exact thresholds: a threshold one low survives ``tb_ilane_smoke``.
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- Register unit: once a reset has been released, neither domain's reset may be asserted again
  until both sides have finished that reset's handshake (about 6 ``reg_clk`` plus 6 ``core_clk``
  cycles), unless the other domain's reset is asserted at the time (register unit page,
  "Resets"): a reset within that window can make the register file perform an access twice or
  answer the wrong access (found by the crossing's proof with resets unrestricted). The limit is
  a restriction on the integrator, not a mend; no checker asserts that the tests keep to it.
- ``amp_ilane_ctx_chk`` accepts an ``ABORTED`` job with a context save open when the job's abort
  line was raised while it was in the lane; it does not check that the save began before the
  abort (the inflate lane page gives no cycle bound). ``tb_inflate_abort_save`` accepts ``OK`` as
  well as ``ABORTED`` for the aborted job and asserts that context bursts follow the abort
  write.
- ``tb_inflate_ctx_dyncut`` errs the whole 512-byte header of the context read; an error later
  in the read (the history) and an error beat of a dictionary load are not tested.
  ``tb_lz4_src_err`` places the failing beat first in its burst at 32-byte-aligned cuts only.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
