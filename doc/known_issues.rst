Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

- **Queue QoS**: two priority classes, weighted round robin, drain and abort. Arbitration is
  plain round robin; the QCTRL fields CLASS, WEIGHT, DRAIN and ABORT are reserved. No requester
  drives the read DMA's abort for a queue abort.
- **Pipelined completions**: the queue manager keeps one record or MSI write in flight per
  queue; a queue of short jobs is bound by the write-response latency.
- **Debug and performance unit**: counters with event select, snapshot and freeze, trace
  records, on-chip event trace, halt, step and debug reads. The units' event outputs end at the
  top level unused; the counter-overflow interrupt source is never raised.
- **Output compaction**: a segment whose offset is not known yet and whose holding buffer is
  full makes its lane wait (output placement page); the provisional region of the destination
  and the compaction engine with its own read and write DMA ports are not built, because no
  provisional-region rule was found that is safe for capacities near the output size. The
  output is the same either way; the time is not (see ``tb_compress_compaction`` and
  ``tb_compress_throughput`` on bring-up below).

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K, lanes 4, 200-cycle
  memory: 21.24 B/cycle (``tb_compress_throughput``, server, ``make test``); huff fixed gives
  22.81 (``tb_compress_throughput_fixed``). The split rule's stagger (``STAGGER_SHIFT = 5``)
  alone bounds the job at 25.9 B/cycle: its last segment does 161,792 bytes of work at 8 B per
  cycle. Each later segment's held output drains only once the earlier segments have ended, so
  the write tail adds about 2,000 cycles per segment (segment unit page, throughput analysis).
  One attempt at the figure; a split rule with a smaller stagger and a placement that learns
  segment sizes earlier are the open options.
- Inflate of zlib level-6 streams at 3 output bytes per cycle per lane, both lanes busy,
  200-cycle memory: 1.78 B/cycle per lane (``tb_inflate_throughput``, server). The lane alone
  decodes 3.44 to 4.46 B/cycle on level-6 streams (unit ``tb_ilane_rate_dynamic``); at the top
  its source read port delivers about 0.9 compressed bytes per cycle. The cause is not found
  (the port's read credits allow 20 bursts); one attempt.
- 500 MHz on ASAP7: ``make synth`` (whole design, first run) gives a core-clock worst slack of
  -2,503.1 ps (reg_clk +2,761.3 ps). The failing data paths were the inflate lane's table fill
  into its 17 distance first-level copies, a structure since replaced (one copy and flop loop
  tables) and not yet synthesized; the other failures are paths from the synchronized reset,
  one unbuffered net to every flop before placement (fix: a reset register per unit at the top,
  not made). The match lane alone after its hash-table change: +152.1 ps. The whole design
  takes over two hours to synthesize on this machine and was not re-run.
- Counters and trace under 1 % throughput loss: not measurable (debug unit not built).

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_compress_throughput`` (server): 21.24 B/cycle against 27 (above).
- ``tb_compress_throughput`` (bring-up): the 512 KiB split job does not finish within the
  test's 400,000 cycles. Probable cause, by reasoning, not confirmed: the lane of segment 1
  waits on its full 16 KiB holding buffer and its feeder keeps up to its cap of 4 of the 8 read
  bursts, so segment 0's feeder runs on its reserved single burst (about 0.6 B/cycle at
  200-cycle memory).
- ``tb_compress_throughput_fixed`` (bring-up): the same job with huff=fixed, the same
  time-out and probable cause.
- ``tb_compress_split_err`` (server and bring-up): after the AXI error in one segment of a
  split job a job of the round does not complete (time-out with a job pending, 200,000 cycles
  per round). A hang after an error; the cause is not found. The test's bound was 1,500,000
  cycles, hours of simulation on server; it was cut to 200,000 (a round takes about 30,000
  cycles on server by estimate) so that the hang is reported within minutes.
- ``tb_compress_htb_contend`` (bring-up): the two lanes' table requests never overlap in this
  test, so its all-lanes-at-once condition is not reached; the outputs match the model.
- ``tb_compress_compaction`` (bring-up): expects compaction reads of the destination; the
  compaction engine is not built (a full holding buffer makes the lane wait).
- ``tb_inflate_throughput`` (server): 1.78 output B/cycle per lane against 3 (above).

Sign-off checks not run
-----------------------

The requirements add coverage (90 % lines and branches and the test plan's cover points),
formal (SymbiYosys proofs of small control blocks) and mutants (30 one-line faults) once every
unit runs at the top level, and ``make pnr`` for a release. None of them is built or run. The
cover points of the test plan are descriptions; no coverage data is collected. ``make synth``
exists and was run once on the whole design and once on the match lane (synthesis page); it is
not part of CI.

Weaknesses
----------

- Possible deadlock, found by reasoning and not reproduced by a test: a later segment of a split
  job whose output waits on its full holding buffer stops its encoder. The token buffer frees a
  half once its rows are read out, before the encoder has finished that block, so the lane can
  close and request a third block while both of its encoder's table halves are still in use.
  The encoder takes that result's ``res`` beat and then waits for a free half before its ``tbl``
  beats; the table builder serves results in request order, so every other lane's result waits
  behind it, segment 0's included, and segment 0 is what the waiting lane needs to end. Most
  likely on bring-up (16 KiB holding buffers) with dynamic split jobs. The fix is a per-lane
  table credit (a lane requests only while its encoder has a free table half for it), or the
  compaction path that removes the wait.

- Table builder: under ``huff = auto`` a block that ends dynamic needs two scans of the 316
  symbols, so large-alphabet blocks come about one per 770 cycles (budget 512) with a latency
  of about 1,160 cycles; ``huff = dynamic`` gives 425 cycles per table and 803 to 874 cycles of
  latency (unit ``tb_htb_rate``).
- Table builder: the 316-cell sort and tree array (four comparators per cell) is the unit's
  largest logic; neither its area nor its timing has been synthesized.
- Token buffer: the histograms are flops (9,480 bits per lane), not RAM: every bin can change
  in every cycle (the unit page argues it).
- Encoder: a lane whose blocks are all stored runs at about 6 B/cycle (the source re-read),
  against 8; each literal/length code-table copy is 5 fake-RAM macros with 19 of 64 bits used.
- Inflate lane: the symbol loop's tables (512 x 7 and 64 x 6 bits) are flops outside the RAM
  wrappers, read in the cycle at a data-dependent offset; ``amp_ilane_dec.sv`` is about 860
  lines, past the coding standard's 600, and is to be split; codes longer than 9 bits
  (literal/length) or 6 bits (distance) leave the one-step loop and cost 4 to 7 cycles each.
- Bring-up: a 4,096-token block cannot reach a code deeper than 15 bits (that needs a total
  weight of 4,180), so the length limit is exercised there only by the table builder's unit
  bench with synthetic histograms.
- Bring-up: with 8 reads outstanding shared by eight read ports the credit pool is 3 bursts; a
  lane that waits on its holding buffer can take the pool from the other lane (above).
- Output placement opens every write DMA stream with tag 0.
- Segment scheduler: the unsupported-result path of the previous release (dynamic and auto jobs
  answered ``UNSUPPORTED``) is still in ``amp_seg_sched`` and is unreachable (any ``huff`` above
  auto is an invalid descriptor); it is to be removed.
- ``.ci/run`` took 33 minutes on an 8-core machine (``make test`` 28 minutes, 209 CPU minutes),
  past the half hour the project keeps it under; the longest tests and the top-level builds set
  it.
- Several top-level tests run past two minutes of wall time on server (``tb_compress_large``
  about 9 minutes, ``tb_compress_rate``, ``tb_inflate_stateful``, ``tb_inflate_zlib``,
  ``tb_inflate_throughput`` 3 to 5 minutes).
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
