Known issues
============

This page lists, a line and a reason each, the features of the requirements that are not built
yet, the targets that are not met or not measured, the tests that fail (they stay in the suite
and are marked as expected failures through ``dv/known_failures.csv``), the checks of the
requirements' sign-off that are not run, and weaknesses found by reasoning or by review. A
release has none of the first three kinds.

Features not built
------------------

- **Multi-lane segmenting and dictionary priming.** Each compress job runs whole on one lane;
  ``lanes`` and ``prime`` are accepted and not used by the scheduler (the match lane itself
  takes a prime length and is tested with one in its unit bench).
- **Huffman table builder, dynamic Huffman and histograms.** ``huff=dynamic`` and ``huff=auto``
  complete with ``UNSUPPORTED`` / ``UNSUP_HUFF`` (``tb_compress_unsupported``). The token
  buffer's buffered (non-cut-through) path exists for them and is not exercised by any test.
- **Dynamic-Huffman inflate.** A dynamic block ends a decompress job with ``UNSUPPORTED`` /
  ``UNSUP_DYN_BLOCK`` at the block's header. Streams of the default, filtered, Huffman-only and
  RLE strategies of zlib therefore do not inflate; only level 0 and the fixed strategy do.
- **Stateful jobs** (context save and restore of history, bit position and checksum): a job
  without both ``first`` and ``last`` completes with ``UNSUPPORTED`` / ``UNSUP_STATEFUL``. The
  read DMA port for context restore and the write DMA port for context save are not
  instantiated.
- **Queue QoS**: two priority classes, weighted round robin, drain and abort. Arbitration is
  plain round robin; no requester drives the read DMA's abort input (the queue manager and the
  compress feeders hold it low).
- **Debug and performance unit**: counters with event select, snapshot and freeze, trace
  records, on-chip event trace, halt, step and debug reads. The units' event outputs end at the
  top level unused; the counter-overflow interrupt source is never raised.
- **Segment compaction** read and write DMA ports (they come with multi-lane segmenting).

Targets not met or not measured
-------------------------------

- 27 input bytes per cycle on 512 KiB, level fast, huff dynamic, prime 8K: not measurable
  (needs multi-lane segmenting and dynamic Huffman).
- 4 KiB compress, lanes=1, huff=dynamic, 100-cycle memory, within 2,400 cycles: not measurable
  (dynamic Huffman not built).
- Inflate of zlib level-6 streams at 3 output bytes per cycle per lane: not measurable (level-6
  streams use dynamic blocks). On level-6 streams made with the fixed strategy the lanes give
  1.91 output bytes per cycle each with both busy (``tb_inflate_throughput``, ``make test``):
  literals decode one per cycle and each match costs one more cycle, so the target is likely
  to be missed on dynamic streams too.
- One requester at 95 % of 32 B/cycle at the top level (``tb_rd_throughput``, server): no
  requester of this release consumes 32 B/cycle (see Failing tests); the read DMA alone gives
  32.00 B/cycle in its unit bench (``tb_rdma_throughput``).
- Bring-up compress lane at its 4 B/cycle on 512 KiB (``tb_compress_rate``, bring-up): 2.24 B
  per cycle at 100-cycle memory (see Failing tests).
- Output size with lanes=4 and prime=32K within 3 % of lanes=1: not measurable (segmenting not
  built).
- Counters and trace under 1 % throughput loss: not measurable (debug unit not built).
- 500 MHz on ASAP7: not measured; ``make synth`` and ``make pnr`` do not exist yet.

Failing tests
-------------

Each is a row of ``dv/known_failures.csv``; it runs in ``make test`` and reports as an expected
failure.

- ``tb_rd_throughput`` (server): the best top-level requester reaches 8.14 B/cycle against
  30.4; the compress feeder is bound by its 8 B/cycle lane and the descriptor fetch by the
  16-entry descriptor cache.
- ``tb_compress_rate`` (bring-up): 2.24 B/cycle against 4; with 8 reads outstanding shared by
  four read ports, a feeder holds at most 2 bursts of 128 B in flight, 256 bytes per memory
  latency.

Sign-off checks not run
-----------------------

The requirements add coverage (90 % lines and branches and the test plan's cover points),
formal (SymbiYosys proofs of small control blocks) and mutants (30 one-line faults) once every
unit runs at the top level, and ``make pnr`` / ``make synth`` for a release. None of them is
built or run. The cover points of the test plan are descriptions; no coverage data is
collected.

Weaknesses
----------

- The match lane's hash-table bucket holds two candidates with their eight data bytes and
  positions, wider than the architecture's bucket; the RAM area is larger than planned.
- The encoder does not use the write port's ``dat_full``: a job that overflows its capacity
  still streams its whole output through the write DMA, which drops the bytes past the capacity.
  The job's time is that of a complete job.
- The queue manager keeps one record or MSI write in flight per queue; a queue whose jobs are
  short is limited by the write-response latency (different queues overlap).
- Read gather lists with many short entries run below the read DMA's full rate: the walker is
  bound by the list latency, about four entries per read latency.
- The bring-up configuration's bandwidth is bounded by its 8 reads and 4 writes outstanding: at
  100-cycle memory latency the 4 KiB compress takes about twice the server's time.
- Decompress top-level tests use streams of up to 96 KiB (the inflate lane's unit bench up to
  256 KiB), not 1 MiB, to keep simulation time within the CI budget.
- The inflate lane decodes a length and its distance in one step through 17 copies of the
  64-entry distance table (about 28 Kbit of flops per lane); neither area nor timing of that
  path has been measured.
- The integration guide does not say what a core-domain reset does to AXI transfers in flight;
  the tests' memory drops them.
- ``make elab`` finds undriven nets through slang's diagnostics (Yosys imports an undriven
  variable as driven by ``'x``).
- Verilator does not check ``or``, ``within`` and ``[->N]`` in concurrent assertions; the
  checkers avoid them, so some properties are written in a weaker, stepwise form.
