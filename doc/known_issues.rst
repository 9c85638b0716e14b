Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

- The short last block of a segment (architecture, "Multi-lane output placement and the segment
  conveyor"): the token buffer closes a block only at ``TB`` tokens or 65,535 source bytes. An
  early close at three tail thresholds was built outside this tree and measured (about 1,320 to
  1,450 cycles from a segment's last search cycle to its size being final on server, against
  1,950 to 2,850 without it and the architecture's 600), but the conveyor's timing model
  (``dv/model/timing``, ``rate_rules.py tail``; segment unit page, "Throughput and the segment
  conveyor") rates that rule below no early close (22.43 against 23.04 B/cycle: it stalls the
  search behind the token buffer's two halves) and zones of 16 KiB counted back from each
  segment's end at 24.32. That rule, with the token RAM packed into whole rows, was built
  outside this tree too, with the two test constructions it broke rebuilt
  (``tb_compress_huff_corner``, ``tb_compress_htb_contend``; both pass there on both
  configurations, as does ``tb_compress_zone``), and ``tb_compress_throughput`` gives 23.23
  B/cycle there; it is not in this tree because it makes ``tb_dbg_overhead`` fail on server:
  with every counter and both traces on the same job runs at 22.944 B/cycle against 23.231
  with them off, a loss of 1.24 % against the test's limit of 1 % (22.941 against 22.917,
  -0.11 %, without the zones). The cause is not analysed. The 600-cycle aim is not reachable
  with two token-buffer halves and the builder's 410 to 830 cycles per table (model and probe);
  a segment's size taken from its last block's table cost rates at 24.22.
- Next release (requirements, "Next release"): Zstandard frame decompression, LZ4
  compression, software-supplied Huffman tables and compress-and-verify are not built. LZ4
  decompression is built (inflate lane page, "LZ4 decoder") except far history: a match whose
  offset is above 32,768 and within the output ends its job with ``UNSUPPORTED`` /
  ``LZ4_OFFSET_FAR`` (lz4 blocks of inputs above 32 KiB usually have such matches). Far history
  (the read DMA's far-history port per inflate lane, the write DMA's durable offset, the
  decode-ahead command queue and its checker) is specified on the inflate lane and write DMA
  pages and not built; LZ4 COMPRESS and every Zstandard job are ``BAD_FORMAT`` at validation.
  The reference model predicts LZ4 DECOMPRESS jobs (``job.expected_result`` through its LZ4
  block decoder, with this release's 32 KiB history), but ``tb_lz4_inflate`` and
  ``tb_lz4_far`` still replace its prediction by records set from the ``lz4`` package and
  ``zlib.crc32`` (``lz4_jobs.set_expected``). Preset
- The conveyor's three decisions are specified but not built in this tree: prime forwarding
  (segment unit page, "Throughput and the segment conveyor", *Prime forwarding*), the table
  builder within 400 cycles and one table per 512 (table builder page), the block taper and the
  new six-segment weights (compression page, "Blocks" and "Segment split"), the lane limit of
  ``lanes`` and the 64 KiB server holding buffers. The reference model already closes blocks on
  the taper zones and uses the new weights, so in this tree every compress job with a segment
  longer than 8 KiB, and every job split six ways, differs from this RTL's output until the
  token buffer's taper and the split tables are built. An earlier early close at three tail
  thresholds and one by 16 KiB zones were built outside this tree (the latter made
  ``tb_dbg_overhead`` fail on server: 1.24 % loss against 1 %, cause not analysed); the
  timing model rates both below the specified taper.
- The conveyor's decisions (architecture, "Multi-lane output placement and the segment
  conveyor"): the block taper (compression algorithm page, "Blocks": zones of 8, 16 and 24 KiB
  counted back from each segment's end, then 32 KiB) and the split tables of the compression
  page's "Segment split" are built (token buffer page, *Block cut*; ``amp_seg_split``); prime
  forwarding, the table builder within 400 cycles and one table per 512, and the 64 KiB
  holding buffers are not built in this tree. The tests of the taper and the split tables
  were run against the reference model of the specification's commit (the model's block cut
  on the taper zones and the new weights; its tests and model are not in this tree yet); their
  results are on the token buffer page, *Verification*.
- Next release (requirements, "Next release"): Zstandard frame decompression, LZ4 in both
  directions, software-supplied Huffman tables and compress-and-verify are not built. Preset
  dictionaries are built in both directions (formats page, "Preset dictionaries"); their open
  points are under *Weaknesses*. The high-ratio level (``level = best``) is built; its size target
  is missed (below).

Targets not met or not measured
-------------------------------

- The debug block's throughput cost (requirements: counters and trace enabled, under 1 %
  loss) with the taper of this tree: ``tb_dbg_overhead`` passes on server (512 KiB compress job:
  23.968 input B/cycle with the debug block idle, 23.979 with every counter and both traces on,
  a loss of -0.05 %; two 16 KiB inflate jobs 2.644 and 2.642 output B/cycle per lane, 0.08 %;
  run on a ``-O0`` simulator of this tree against the specification's model). An earlier close
  by 16 KiB zones, built outside this tree, had failed it (22.944 on, 23.231 off: 1.24 %). By
  the RTL the debug block has no path into a compress job before its record: the counters and
  the event trace only observe (the event bus ``amp_evt_if`` has no ready; the trace slots come
  from monitor ports and go to an on-chip RAM), the halt outputs stay at RUN in the test, and
  the job trace writes a job's trace record through its own write DMA port only after the
  queue manager has issued that job's completion record (the record port is in the write DMA's
  priority class), so it cannot delay the measured interval (doorbell to the record's last W
  beat). The test runs its "on" job second, on new source and destination buffers, with the
  queue ring, the DMAs' ID pointers and the round-robin pointers (table builder, write DMA)
  where the first job left them, so its figure also compares a first and a second job; the
  sign of the difference changed with the block rule (-0.11 % without zones, +1.24 % with the
  16 KiB zones, -0.05 % with this taper), which a cost of the debug block would not do. No
  change was made in ``rtl/dbg``. Not shown: which of those states moved the 16 KiB-zone run
  (a probe running the same job off, on, off, on in one simulation has not been run), and the
  test's figure stays sensitive to them.
- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory: 22.92 B/cycle (``tb_compress_throughput``, server, ``make test``; 21.24 before the
  segment conveyor), on the former split without forwarding, taper or the faster builder. The
  conveyor's block-level timing model, calibrated on three runs within 0.4 % (segment unit
  page, "Throughput and the segment conveyor"), rates the specified rules (taper, forwarding,
  the builder at its budget, the new weights) at 24.82 B/cycle, not the 28 the architecture
  asks of the model: a split of this form cannot reach 28 there, since the lanes' own work
  (search at 8 B/cycle, primes at 16) with the first data and an 8 KiB last block bounds six
  segments at 28.18 and eight at 27.80, and segments that must end in order leave lanes idle at
  the end. Levers left outside the split and taper: a segment's size from its last block's
  table cost, priming faster than 16 B/cycle, a faster write port.
  memory: 23.97 B/cycle with the block taper and the new six-segment weights
  (``tb_compress_throughput``, server, 21,874 cycles from doorbell to record, 1,762 of them
  after the last search input; run on a ``-O0`` simulator of this tree against the
  specification's model, output equal to the model's; without prime forwarding, which reads
  41,216 bytes more than once, and with the builder of 818 cycles per table); 22.92 before the
  taper (``make test``), 21.24 before the segment conveyor. Third attempt, the first with the conveyor: the job runs as six segments
  of the split rule (compression page, "Segment split"), two per lane, each lane's second
  segment starting 21 cycles after its first one's last input (feeder read-ahead); the last
  search input is 3,231 cycles before the record, mostly the last blocks' tables and encodes.
  The conveyor's timing model, calibrated on two runs of the test within 1 % (segment unit
  page, "Throughput and the segment conveyor"), rates the best split of this form at 25.62
  B/cycle with a 600-cycle last block and at 24.65 with 1,400 cycles; in that measurement every
  later segment re-read its prime (552 KiB of reads at 31.9 B/cycle is 17,720 cycles of the 19,418 that
  27 B/cycle allows) and four lanes at 8 B/cycle equal the read rate, so lanes that end early
  leave the read channel idle. Priming at 16 B/cycle (this release's match lane) changes
  nothing in the model for this job, since the read channel is saturated whenever a segment
  primes. Next levers: the early close by 16 KiB zones (model 24.32) and a segment's size from
  its last block's table cost (with it, 24.22 to 24.78). Prime forwarding (segment unit page) is
  built since; the test has not been run with it.
- 500 MHz on ASAP7 (``make synth``): no whole-design figure. The last whole runs were stopped
by a memory guard (57 minutes, 7.2 GB of Yosys, with the machine's free memory under 2 GB and
other builds beside it) or ended by the out-of-memory killer (52 minutes, 12.9 GB); none was
started since. Unit by unit (synthesis page, "Unit runs"; ``AMP_UNIT=<unit>`` of ``make
synth``'s script), setup at the slow corner before placement, raw / buffered:

  - the inflate lane meets it raw and fails buffered, fourth attempt (the dynamic header's
    code-length symbol in two cycles, match then take, one cycle more per code-length
    symbol; ``AMP_UNIT=ilane NUM_CORES=2 syn/run_synth.sh``, commit b033aa0): +52.6 ps raw
    with no failing end point, -138.6 ps on 52 end points buffered (-78.9 / -253.0 ps on 48 /
    62 before it, through the header decoder's match). Every failing path now starts at the
    window head ``u_bitrd/head_q`` and runs through the symbol loop: the loop-table read, the
    loop's selection and consumption, the decoder's OR of the consumptions and the window's
    late shift (the head itself, 48), and the loop's step into three decoder flops (-79.2 ps)
    and the end flag (-2.6 ps). The next cut (the loop's second code taken off the late shift
    by a one-hot select of heads shifted per candidate offset) is not built.
  - the segment unit meets it: +656.1 / +426.6 ps (the conveyor and the holding buffer in eight
    address groups; -3,290.2 ps raw before them); the match lane +767.7 / +676.5 ps with level
    best, synthesized before its last change (the assembler's held bytes-left field at level
    best); the encoder +436.2 / +523.8 ps and the queue manager +248.5 / +81.0 ps; the register
    unit, read DMA, token buffer, write DMA and debug unit in their last runs (the read DMA's
    and the debug unit's area changes of this release not synthesized).
  - the table builder (sort and tree array as one-hot AND-OR selects): +662.4 ps raw with no
    failing end point, 462,276 cells (the 316-cell array 243,675, 48 % of its area); Yosys took
    1 h 34 min at 3.86 GB, about an hour of it in ABC on the array; buffered view +446.0 ps,
    no failing end point. It meets the clock.
- Level best, output size on the 512 KiB mix (lanes 4, prime 8K, huff dynamic): 268,494 bytes,
  108.6 % of zlib level 6 (247,210) and 108.8 % of level 9, against at most 105 % of level 6
  (``tb_compress_best_mix``, server, ``make test``); 94.8 % of this block's default level. The
  model of the specified rule gives the same bytes, so the gap is the rule, not the RTL; the
  register reset values (NICE = GOOD = 258) already give the model's smallest output of the
  values tried (``test_model_best_lengths``).
- Level best on bring-up at the top level: 0.66 to 1.00 input B/cycle per segment
  (``tb_compress_best_mix``, bring-up, printed), against 1 B/cycle per lane; the lane alone runs
  at 1.000 (unit ``tb_mlane_best_rate``). The cause is not analysed. On server the lanes reach
  2.050 to 2.107 B/cycle over their segments, but segment 0 alone, from its command to its last
  input beat, 1.992; the whole job runs at 6.907 B/cycle from doorbell to record, below the
  8 B/cycle that four lanes at 2 would give.
- Table builder latency: the architecture's budget is 400 cycles from request to the end of the
  result for full alphabets, under ``huff = dynamic`` and ``huff = auto`` (architecture,
  "Multi-lane output placement and the segment conveyor", decision 2). Measured (unit
  ``tb_htb_rate``): ``huff = dynamic`` 757 cycles worst on server and 764 on bring-up (818 and
  852 before the header was packed during the table), ``huff = auto`` ending dynamic 890 on
  bring-up (its one auto request; 922 before); the rate, 426.0 and 426.1 cycles per table, meets
  the 512 budget. The budget cannot be met behind the present result port (one ``tbl`` beat per
  cycle, 316 of them, then the header) with a tree of one merge per cycle: the table builder
  page, "Latency budget", gives the figures and the structure that fits (four entries per
  ``tbl`` beat, a change of ``amp_htb_if``, the encoder's table loader and the unit bench's
  encoder agent; two tree merges per cycle; eight counters per cycle into the sorter). None of
  it is built.

- LZ4 decompression, at least 6 output bytes per cycle per inflate lane with both lanes busy
  on the 512 KiB mix (architecture, "Performance budgets"): not measured, as that mix's lz4
  block has matches past 32 KiB (far history is not built; ``tb_lz4_far`` fails). On 32 KiB
  jobs, whose matches stay inside the history, ``tb_lz4_inflate`` prints the rate (figures in
  the inflate lane page, "Timing and rates"). The construction's limit on this mix: its lz4
  sequences average 11.8 output bytes, and the lane takes two commands (a literal run and a
  copy) per sequence through a command FIFO of one push per cycle into a copy engine of one
  command per cycle, so about 5.9 B/cycle at best on sequences with literals; meeting 6 needs
  a literal run and a short copy in one copy-engine beat.

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 22.92 B/cycle against 27 (above).
- ``tb_htb_rate`` (both configurations): it asserts the builder's budget of 400 cycles from
  request to the end of the result (full alphabets, ``huff = dynamic`` and ``auto``) and 512
  cycles per table sustained; this builder ends its result 805 to 852 cycles after the request.
- ``tb_compress_conveyor`` (both configurations): its forwarding round checks each split job's
  source reads against ``N`` plus the prime parts that are not forwarded, and this design
  re-reads every later segment's whole prime; its jobs also expect the model's taper and
  weights (above).
- ``tb_compress_throughput`` (server): 23.97 B/cycle against 27 (above).
- ``tb_compress_throughput`` (server): 22.92 B/cycle against 27 (above), measured before prime
  forwarding; not re-measured with it.
- ``tb_compress_table_credit_hold`` (server): fails on this tree at its first construction
  check, before any job runs (1,029 ns simulated): the model's block 8 of the tuned segment 2
  of its dynamic job ends at bit 1,035,372 (token 129,229), outside the encoder's stop window
  1,050,130 .. 1,050,258 that its ``TUNE`` was measured for; the model's block cut of that
  segment has moved since the tuning. Past that check its construction would not fit the
  segment unit's lane limit either (segment unit page: a job holds at most ``r`` lanes at
  once): its 840 KiB ``lanes = 2`` job is cut into four segments (the model's
  ``segment_plan``: 172,200 to 262,080 bytes), which run on at most two lanes at a time, so
  the test's wait for all four lanes to stall at their token-buffer input and encoder output
  with W held cannot be met, and segment 2 does not run while W is held (read from the split
  rule and the page, not run). A ``lanes = 4`` job of this length is cut into eight segments,
  segments 0 to 3 of 88 to 160 KiB, below the holding buffer plus two token-buffer halves. The
  construction still has to be rebuilt for server (two ``lanes = 2`` jobs at once, or a
  ``lanes = 4`` job long enough that each of its first four segments overfills its lane), with
  the tuned segment's stop measured again on the design. On bring-up (a 64 KiB ``lanes = 2``
  job of two segments on the two lanes, which the lane limit allows) it passes. With the token
  buffer's request gate removed in a copy of the RTL (``make mutants``, row m31, bring-up) its
  cycle watchdog fires. The credit it guards is also proved (``make formal``,
  ``tokbuf_credit`` and ``enc_credit``).
- ``tb_compress_best_mix`` (server): level best's output is 108.6 % of zlib level 6's against at
  most 105 % (above).

- ``tb_lz4_far`` (both configurations): far history is not built, so the first LZ4 match past
  32 KiB ends its job with ``UNSUPPORTED`` / ``LZ4_OFFSET_FAR`` instead of the data (above; on
  bring-up its first batch gives six records with status 0x02; server not run).

- ``tb_invalid_desc`` (both configurations), ``tb_compress_invalid`` and ``tb_dma_backpressure``
  (both), ``tb_dict_invalid`` (server): their invalid descriptors and the model's validation
  (``Descriptor.validate``) predate the formats page's format code (``fmt_hi``, bit 13, out of
  the former reserved bits) and its checks 4 and 12, which the queue manager implements: a
  DECOMPRESS with ``fmt`` 3 is now an LZ4 job (``tb_invalid_desc`` on bring-up: its job reads
  a source outside every readable region, 8 errors), ``rsvd_lo = 1`` sets ``fmt_hi``
  (format code 4, ``BAD_FORMAT``, not ``RSVD_NONZERO``: ``tb_compress_invalid`` on bring-up),
  an LZ4 DECOMPRESS without ``flag_first`` or with ``flag_dict`` is ``LZ4_OPTION`` (not
  ``BAD_FORMAT``: ``tb_dma_backpressure`` on bring-up, err 0x0C where 0x02 is expected). The
  tests and the model's validation follow the page once the model's LZ4 part is written. Run on
  bring-up only; the server runs and ``tb_dict_invalid`` on server are read from their
  descriptors, not run.
- ``tb_dict_compress`` (bring-up): fails since prime forwarding and ``2 * NUM_CLANES`` job slots
  (segment unit page); it passed before them. The encoder's table-credit checker
  (``amp_enc_htb_chk``, ``a_held_max``: at most two table results held) fires on lane 1 at
  66,131 ns of the run. With four job slots on bring-up up to four of the test's small jobs of
  mixed Huffman modes run at once and one lane holds two jobs' segments, which the two slots
  before did not allow as often. Not analysed: whether the encoder's credit or the checker's
  count of releases across two jobs' segments is wrong is not known; the server run was not
  made.

Sign-off checks not run
-----------------------

``make formal`` (SymbiYosys, ``dv/formal``; test plan, "Formal proofs") runs twelve proofs of
small control blocks, each property with a concurrent twin in the bound checkers, in CI. The
other sign-off targets exist but have not passed, so CI does not call them:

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
- ``make pnr`` (synthesis page, "Layout") has laid out one unit of the bring-up configuration,
  the register unit: routed with no DRC violation, no unrouted net and positive setup and hold
  slack at both corners (2,736 cells, 44 % utilisation, WC +904.9 / +64.9 ps, BC +1,054.2 /
  +30.7 ps setup / hold). The queue manager's run (61,866 cells) was stopped in detailed
  placement for time and the other units were not started. The fast-corner library has about
  28 timing arcs the slow-corner one lacks (OpenSTA warning STA-1111); their timing at the fast
  corner was not examined.
- The netlist tests (the bring-up netlist through one top-level test, and leaving reset from X
  in Icarus) are not built: no whole bring-up synthesis was run. The simulation models of the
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
  reasoning. ``tb_compress_table_credit_hold`` builds the case on both configurations (every
  lane held with two closed blocks in its token buffer and both table halves held, the narrow
  state on one lane of the dynamic job; not on every lane) and passes on both. Its three credit
  properties of the page (halves plus pending requests, type-queue level plus pending requests,
  the token-port hold after an end-of-block beat) are bound (``amp_tokbuf_credit_chk``) and,
  with the encoder side, proved on small parameters.
- Formal (``make formal``): the encoder's token-port hold and the queue manager's completion
  ring order are not proved (SVA only); the encoder-credit proof assumes the hold and the
  reasoning. ``tb_compress_table_credit_hold`` passes on bring-up and has not been shown to
  pass on server (failing tests, above). Its three credit properties of the page (halves plus pending requests,
  type-queue level plus pending requests, the token-port hold after an end-of-block beat) are
  bound (``amp_tokbuf_credit_chk``) and, with the encoder side, proved on small parameters.
- Formal (``make formal``): the encoder's token-port hold, the queue manager's completion
  ring order, the inflate lane's read order (``amp_ilane_rdord_chk``: it lives in the lane's job
  control, which has no block small enough to prove alone) and the read DMA's rule that an idle
  port holds no credit (``amp_rdma_idle_sva``: it spans the return control and the credit
  counters) are not proved (SVA only); the encoder-credit proof assumes the hold and the
  builder's result order; the clock-crossing proof takes ideal synchronizers and one joint
  reset; every proof uses small parameters (the server sizes are checked by the SVA twins in
  simulation only); six harness invariants have no SVA twin; the new SVA twins have not been
  shown to fail in simulation; the token buffer's request-gate fault is caught only with a base
  case of 16 (its proof runs at depth 4).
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
  only (a grant cannot be timed from the compress port), and the round-robin order inside a
  round is not checked (only shares).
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
- ``amp_clkgate`` has no instance in either configuration: no idle-lane clock gate is built,
  and ``test_en_i`` drives nothing (integration page).
- ``.ci/run`` took 38 min on an 8-core machine (``make test`` 28 min 54 s, 595 passed and 5
  expected failures; ``make formal`` 12 of 12), measured once on a clean clone with one layout
  run (two threads) beside it, past the requirements' aim of half an hour; lint and elab run
  first and one after the other (about 11 minutes with the package install); on a 2-core
  machine the run is estimated at well over 90 minutes, not measured. The longest tests set the
  wall time (``tb_compress_table_credit_hold`` on server, which in that run ended on its
  construction wait, ``tb_queue_qos_wrr``, ``tb_compress_large``, ``tb_compress_size`` and
  ``tb_compress_random``); the first tests' times include the wait for the simulator builds.
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
