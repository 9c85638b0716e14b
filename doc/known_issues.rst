Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

None that this page knows of among the requirements' features; the sign-off checks below are
not built.

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory: 21.24 B/cycle (``tb_compress_throughput``, server, ``make test``). Two attempts. A
  probe of the job (segment unit page, "Throughput and the stagger") shows each lane searching at
  about 8 B/cycle and the write channel saturated from the end of segment 0 on (227,806 bytes
  in 7,120 cycles, 32.0 B/cycle): the output of segments 1 to 3 can go to its final place only
  once segment 0's size is final, 1,950 to 2,850 cycles after its search ends (its last
  block's table, then that block's encode). A timing model calibrated on the run rates
  ``STAGGER_SHIFT`` 4 to 7 at 19.6 to 21.2 B/cycle (5, the rule, is the best), and 23.7 B/cycle
  for the best split even with no last-block delay, so 27 is out of reach of this placement at
  this job's 55 % output ratio. Changes the page rates: a short last block per segment in the
  token buffer (about 23.0, changes the output), each segment's final size reported from its
  last block's table cost before the encode (about 22.1, output unchanged).
- 500 MHz on ASAP7 (``make synth``): no whole-design figure for the present tree. The whole
  run was ended by the out-of-memory killer three times (the last after 52 min of Yosys at
  12.9 GB, with other builds sharing the machine's 23 GB); it needs a machine to itself. Unit
  by unit (synthesis page, "Unit runs"; ``AMP_UNIT=<unit>`` of ``make synth``'s script), setup
  at the slow corner before placement: the encoder -218.5 ps (19 end points, the output
  accumulator's ready back through the packer into the distance code table reads), the queue
  manager +63.5 ps without buffer trees but -175.3 ps (13 end points) with the pre-placement
  buffer trees (the descriptor cache's credit count through the fetch start condition and the
  64-queue weighted round robin to the fetch credit; the dispatch arbiter -34.5 ps), after this
  release's registered fetch eligibility (-53.8 ps and -223.7 ps before it), the
  inflate lane -112.0 ps (57, from its window head register through the decoder's step logic;
  -1,132.6 ps before this release's loop pipeline), the segment unit -3,290.2 ps without buffer
  trees (each holding buffer's read address drives 160 macros) and +622.7 ps with them; the
  register unit, read DMA, match lane, token buffer, write DMA and debug unit meet 2,000 ps.
  The table builder has no figure: its run was ended by the out-of-memory killer after 21 min
  (an earlier one was stopped after 47 min in the mapping of its sorter). Two attempts at
  the whole design, the inflate lane and the queue manager; one at the encoder (a registered
  ready between its packer and accumulator meets timing, +403.8 ps, in a build of its own, but
  moves the point where ``tb_compress_table_credit_hold`` finds the encoder stopped, whose
  tuning must follow; not in this tree).
- Table builder under ``huff = auto``: a block that ends dynamic takes 922 cycles from request
  to the end of its result (``tb_htb_rate`` on bring-up, its one auto request; 1,198 before
  this release's four-symbol cost scan; 932 to 943 on both configurations in a modified copy of
  the test, not committed, in which every auto block ends dynamic) against the architecture's
  budget of about 900; ``huff = dynamic`` (818 / 852 cycles worst, server / bring-up) is within
  it, and the requirements' 4 KiB dynamic target (``huff = dynamic``) is met.

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 21.24 B/cycle against 27 (above).
- ``tb_compress_htb_contend`` (bring-up): at most 1 of the 2 lanes requests a table at once.
  With the two-request table credit (table builder page) results never wait, and the builder
  (about 426 cycles per table) is faster than a bring-up lane closes its 4K-token blocks (at
  least 1,024 cycles), so both lanes request at once only when their requests appear in the
  same cycle; the test's jobs start a few register writes apart. The test passed on bring-up
  before the table credit; on server it passes again (4 of 4 lanes at once in its auto round).
  The outputs match the model.

Sign-off checks not run
-----------------------

The requirements add coverage (90 % lines and branches and the test plan's cover points),
formal (SymbiYosys proofs of small control blocks) and mutants (30 one-line faults) once every
unit runs at the top level, and ``make pnr`` for a release. None of them is built or run. The
cover points of the test plan are descriptions; no coverage data is collected. ``make synth``
exists and was run as the synthesis page records; it is not part of CI.

Weaknesses
----------

- Output compaction uses a per-segment provisional region computed from a proven bound of a
  segment's output and the room the capacity leaves, with provisional bytes only below a lower
  bound of the job's output size (output placement page), not the architecture's ``dst + k x
  cap / N`` region, which would never apply to a capacity close to the output size. Where no
  room is left the lane waits, as before. A read error during a read-back is reported as an
  AXI write error; bytes held in a holding buffer when a job is stopped are still written.
- The table credit (two requests per lane, table builder page) removes a deadlock found by
  reasoning. ``tb_compress_table_credit_hold`` builds the page's circular state (every lane's
  token buffer and encoder stalled by held write data, a lane with a block's last token beat
  out, the next block closed and no free table half) and requires it, but it has not been shown
  to hang on a design without the credit (on the tree before the credit the encoder stopped
  elsewhere, as that tree's placement wrote provisional bytes). Its stop point is tuned on the
  design's buffering (32 B and 16 B past the holding buffer): a change there makes its
  construction check fail and the tuning must be redone. Three credit properties of the page
  are not bound (halves plus pending requests, type-queue level plus pending requests, the
  token-port hold after an end-of-block beat); the token-buffer and encoder checkers cover the
  counts at the ports, and the encoder-side check allows the half's release in the cycle of the
  releasing token beat, one cycle later than the page.
- Table builder: the rank RAM has a four-bank copy for the cost scan and the frequency RAM a
  second reader; the 316-cell sort and tree array is the unit's largest logic; not synthesized.
- Token buffer: the histograms are flops (9,480 bits per lane), not RAM: every bin can change
  in every cycle (the unit page argues it).
- Encoder: a lane whose blocks are all stored runs at about 6 B/cycle (the source re-read),
  against 8; each literal/length code-table copy is 5 fake-RAM macros with 19 of 64 bits used.
  ``res_ready`` of the table credit depends on the type queue's pop without a register.
- Inflate lane: the symbol loop's tables (1,024 x 7 and 64 x 6 bits) are flops outside the RAM
  wrappers, read through 11 literal/length and 16 distance ports at once (about 126,000 cells:
  the lane is 330,506 cells in its unit run, 195,311 before); ``amp_ilane_dec.sv`` (751 lines)
  and ``amp_ilane.sv`` (841 lines) are past 600 lines in total;
  codes longer than 10 bits (literal/length) or 6 bits (distance) leave the one-step loop and
  cost 3 cycles each.
- Debug unit: read latencies of 65,536 cycles or more wrap; after a block step HALTED is held
  low for a fixed 4 cycles while the lanes' ``stopped`` falls; job trace write statuses are not
  checked; no unit bench; not synthesized (about 9,700 flops and 35,072 RAM bits on server,
  counted from the RTL).
- Queue QoS: the dispatch pick over the 64-bit queue vector is one pipeline stage (prefix ORs,
  proved equal to the earlier form by Yosys ``equiv_induct`` for 64, 4 and 1 queues): +173.6 ps
  without buffer trees, -34.5 ps with them (queue manager unit run). A queue that becomes
  eligible for fetch is granted one cycle later than before the registered eligibility, and one
  queue fetches at most every fourth cycle.
  Dispatch shares are printed by ``tb_queue_qos_wrr`` but not checked: the weight-0 queue holds
  about 2 of the 16 cache entries, so no window keeps every queue's dispatch backlogged; the
  weighted round robin at dispatch is not verified by a test (fetch shares are).
- The queue manager's order checker (``amp_qm_order_chk``) binds internal signals of the
  descriptor cache and queue state; it relies on the write DMA returning statuses in open
  order, a rule of that unit's page. ``tb_dbg_jtrace`` checks ``JTRACE_HEAD + JTRACE_DROPS``
  against the records issued and at least one drop, not the cycle of each drop.
- Pipelined completions: the record and MSI engines take one record or MSI every 3 cycles
  (server), above the 16-entry cache's bound but not the port's maximum. With 16 record slots
  and 4 trace-write slots a flood of NOPs drops more job trace records than before (within the
  written drop rule).
- Bring-up: a 4,096-token block cannot reach a code deeper than 15 bits (that needs a total
  weight of 4,180), so the length limit is exercised there only by the table builder's unit
  bench with synthetic histograms.
- Bring-up: split jobs run mostly one segment after another: a later segment waits once its
  16 KiB holding buffer fills, since its provisional bytes stay above the job's output bound.
- Storage (synthesis page, "Storage"): the token buffers use their register-file macros to
  38 %, the inflate history to one eighth, the write DMA port buffers (4,608 bits, just over the
  flop limit) to 11 % of 5 macros each, the descriptor cache to one eighth. The segment unit's
  holding-buffer read address drives 160 macros: its wire delay is known only after placement.
  The read DMA's buffered margin is +204 ps over 43 logic levels (shared credit counter).
- The unit synthesis tops (``syn/amp_syn_<unit>.sv``) are linted by ``syn/lint_tops.sh``
  (slang, Verilator ``-Wall``, Verible), which ``make lint`` does not call.
- The simulation builds make public only the ports and nets of ``amp_top`` and its interface
  instances (``dv/tests/top/amp_top_public.vlt``) and the bench wrappers' signals
  (``dv/tests/units/common/unit_public.vlt``): a test that reads a signal deeper needs a line
  there.
- Bring-up: with 8 reads outstanding and nine read ports the descriptor fetch has no reserved
  read credit (the compaction read port takes it) and waits for the pool when it is busy.
- ``.ci/run`` took 15 min 30 s on an 8-core machine (``make test`` 10 min 49 s; 82.3 CPU minutes
  of user time for the whole run), measured once on a clean clone; an earlier run of the same
  day took 23 min 23 s while two unit syntheses shared the machine. Lint and elab run first and
  one after the other (about 5 minutes with the package install); on a 2-core machine the run is
  estimated at 45 to 60 minutes, not measured. The longest tests set the wall time:
  ``tb_compress_large`` (268 s server, 215 s bring-up), ``tb_compress_size`` and
  ``tb_compress_random`` (server, about 200 s), the bring-up 512 KiB throughput tests (about 175
  s each); the first tests' times include the wait for the simulator builds.
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
