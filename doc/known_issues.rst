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
- Next release (requirements, "Next release"): Zstandard frame decompression, LZ4 in both
  directions, software-supplied Huffman tables and compress-and-verify are not built. Preset
  dictionaries are built in both directions (formats page, "Preset dictionaries"), but on
  bring-up a decompress job with a dictionary and more than a few output bytes gets no record
  (*Failing tests*); their other open points are under *Weaknesses*. The high-ratio level (``level = best``) is built; its size target
  is missed (below).

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory: 22.92 B/cycle (``tb_compress_throughput``, server, ``make test``; 21.24 before the
  segment conveyor). Third attempt, the first with the conveyor: the job runs as six segments
  of the split rule (compression page, "Segment split"), two per lane, each lane's second
  segment starting 21 cycles after its first one's last input (feeder read-ahead); the last
  search input is 3,231 cycles before the record, mostly the last blocks' tables and encodes.
  The conveyor's timing model, calibrated on two runs of the test within 1 % (segment unit
  page, "Throughput and the segment conveyor"), rates the best split of this form at 25.62
  B/cycle with a 600-cycle last block and at 24.65 with 1,400 cycles; every later segment
  re-reads its prime (552 KiB of reads at 31.9 B/cycle is 17,720 cycles of the 19,418 that
  27 B/cycle allows) and four lanes at 8 B/cycle equal the read rate, so lanes that end early
  leave the read channel idle. Priming at 16 B/cycle (this release's match lane) changes
  nothing in the model for this job, since the read channel is saturated whenever a segment
  primes. Next levers: the early close by 16 KiB zones (model 24.32) and a segment's size from
  its last block's table cost (with it, 24.22 to 24.78).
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
- Table builder under ``huff = auto``: a block that ends dynamic takes 922 cycles from request
  to the end of its result (``tb_htb_rate`` on bring-up, its one auto request; 932 to 943 on both
  configurations in a modified copy of the test, not committed, in which every auto block ends
  dynamic) against the architecture's budget of about 900; ``huff = dynamic`` (818 / 852 cycles
  worst, server / bring-up) is within it, and the requirements' 4 KiB dynamic target is met.

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 22.92 B/cycle against 27 (above).
- ``tb_compress_table_credit_hold`` (server): rebuilt on the conveyor split (on server an
  840 KiB ``lanes = 2`` job of four segments on the four lanes, the tuned segment 2 stopped on
  this design's measured stop; on bring-up two segments of 96 KiB, where it passes). On server
  its first round reaches the page's narrow state on every lane and completes (the record
  50,134 cycles after the release); its second round ends on the test's 400,000-cycle wait for
  every lane's token buffer input and encoder output to stall while W is held, with that
  round's job still without its record. Not analysed further: whether the lanes never all stall
  in the second round's construction or the job does not finish is not known. With the token buffer's
  request gate removed in a copy of the RTL (``make mutants``, row m31) its cycle watchdog fires
  on bring-up. The credit it guards is also proved (``make formal``, ``tokbuf_credit`` and
  ``enc_credit``).
- ``tb_compress_best_mix`` (server): level best's output is 108.6 % of zlib level 6's against at
  most 105 % (above).
- ``tb_dict_inflate`` and ``tb_dict_invalid`` (bring-up): a decompress job with a preset
  dictionary and more than a few output bytes never completes (``tb_dict_inflate``: a zlib
  job with FDICT, a 1,000-byte dictionary and 4,000 bytes out, no record after 79,652 cycles;
  ``tb_dict_invalid``: a raw job with a 4,000-byte dictionary). A hang, so no release. Not
  analysed; suspected, not shown: the inflate lane issues its source read while it loads the
  dictionary through the context read port, which has no reserved read credit on bring-up
  (8 reads outstanding for nine ports), so the source read's bursts, not consumed while the
  load runs, can take the whole shared pool. Dictionary jobs of the earlier parts of both tests
  (0 or 1 output bytes) complete; both tests pass on server.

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
  reasoning. ``tb_compress_table_credit_hold`` passes on bring-up and has not been shown to
  pass on server (failing tests, above). Its three credit properties of the page (halves plus pending requests,
  type-queue level plus pending requests, the token-port hold after an end-of-block beat) are
  bound (``amp_tokbuf_credit_chk``) and, with the encoder side, proved on small parameters.
- Formal (``make formal``): the encoder's token-port hold and the queue manager's completion
  ring order are not proved (SVA only); the encoder-credit proof assumes the hold and the
  builder's result order; the clock-crossing proof takes ideal synchronizers and one joint
  reset; every proof uses small parameters (the server sizes are checked by the SVA twins in
  simulation only); six harness invariants have no SVA twin; the new SVA twins have not been
  shown to fail in simulation; the token buffer's request-gate fault is caught only with a base
  case of 16 (its proof runs at depth 4).
- Segment conveyor: four job slots while the lanes hold up to eight segments; lane ``l`` always
  runs segments ``l`` and ``l + NUM_CLANES`` of a job (the order the split makes them end in),
  even when another lane is idle by then; a stop of a lane's second segment takes effect when it
  becomes the lane's oldest; stops with two segments queued on a lane are exercised only by the
  top-level tests. The descriptor's ``lanes`` field selects the split's count row (up to ``2 r``
  segments for ``lanes = r``), not a lane limit: a ``lanes = 2`` job of four segments may run on
  four lanes at once when they are free.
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
- Storage (synthesis page, "Storage"): the token buffers use their register-file macros to
  38 % (a packed organisation of 96 macros per lane, in eight row groups with their own
  registered addresses, was built outside this tree with the zone close, synthesized at
  +889.7 / +836.5 ps raw / buffered and run at the top level on both configurations; not in
  this tree, above), the write DMA port buffers (4,608 bits, just over the flop limit) to 11 % of 5
  macros each, the descriptor cache to one eighth. The inflate history is now two RAMs of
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
- Bring-up: with 8 reads outstanding and nine read ports the descriptor fetch has no reserved
  read credit (the compaction read port takes it) and waits for the pool when it is busy.
- Preset dictionaries: a later segment's prime never reaches into the dictionary under the
  split rule (later segments start at or past the window), so that rule is covered only by the
  model's self-test with an explicit segment list; on bring-up a dictionary longer than the
  4 KiB window is primed whole (up to 4,096 cycles) though only its last 4 KiB can match; the
  dictionary's prime in a split job shares the checksum engine with the other lanes and its
  rate there is not measured; DICTID is checked by the top-level tests, not by a bound
  checker. Inflate: the history load runs at 16 B/cycle by construction (measured outside the
  suite only); a zlib load starts after FLG, adding one read latency; a first zlib job whose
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
  wall time (``tb_compress_table_credit_hold`` on server, an expected failure that ends on its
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
