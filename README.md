# Amphora-CDE

Deflate compression and decompression offload engine for server processors: raw Deflate, zlib
and gzip, compress lanes with hash-based match search, inflate lanes, 64 job queues, a 256-bit
AXI4 manager port for DMA and an AXI4-Lite register port. SystemVerilog RTL, a pyuvm/cocotb
testbench over Verilator and a Python reference model. The specification is in `doc/`
(reStructuredText; start at `doc/index.rst`).

## Block diagram

```
 AXI4-Lite --> [csr: AXI4-Lite | clock crossing | registers] --> queue and debug registers
                                   |
 [qm: 64 queues, descriptor cache, dispatch, completion] --fetch--> [rdma] <-- AXI4 AR/R
    | compress jobs                    | decompress jobs              ^ in order per port,
    v                                  v                              | shared credit pool
 [seg: split, priming, feeders, CRC-32/Adler-32 and combine] ==> [mlane x4: search + selector]
    --> [tokbuf x4: blocks, histograms] <--> [htb: shared Huffman table builder]
    --> [enc x4: fixed/dynamic/stored, framing] --> [seg placement: holding buffers,
         provisional writes and compaction read-back] --> [wdma]
 [ilane x2: inflate, copy engine, context save/restore] ----------------> [wdma] --> AXI4 AW/W/B
 records and MSI writes (qm) --------------------------------------------> [wdma]
 [dbg: counters, event bus, read latency, job trace ring, event trace, halt/step, debug reads]
```

## Configurations

| parameter | server (default) | bring-up (`rtl/top/amp_bringup.f`) |
|---|---|---|
| compression lanes x bytes/cycle | 4 x 8 | 2 x 4 |
| inflate lanes | 2 | 1 |
| queues | 64 | 4 |
| AXI4 data width | 256 | 128 |
| hash banks x buckets per lane | 16 x 256 | 4 x 128 |
| compression window | 32 KiB | 4 KiB |
| token buffer per lane | 2 x 16K | 2 x 4K |
| output holding buffer per lane | 128 KiB | 16 KiB |
| reads / writes outstanding | 64 / 32 | 8 / 4 |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3.11.
`.ci/run` installs the Python packages (`dv/requirements.txt`) and runs the test command:

    make ci

which runs `make lint elab test formal` side by side (`CI_JOBS` make jobs, default `nproc`;
each target's output is printed whole when it ends).

- `make lint`: Verilator `-Wall` and slang on both configurations (waivers in `lint/*.vlt`,
  each with its reason), Verible format check of every SystemVerilog file.
- `make elab`: slang's undriven-net and unassigned-variable checks, then Yosys elaboration of
  both configurations: no latch but the clock-gate cell's, no combinational loop, no multiply
  driven net.
- `make test`: pytest over the reference-model self-tests (`dv/model/tests`), the unit benches
  (`dv/tests/units/{rdma,wdma,mlane,htb,ilane}`) and the top-level tests (`dv/tests/top`), on
  fixed seeds, with the bound assertion checkers of `dv/sva` compiled in. Tests in the
  known-issues list (`doc/known_issues.rst`, `dv/known_failures.csv`) run and report as
  expected failures.
- `make formal`: SymbiYosys proofs (`dv/formal`) of small control blocks: the common FIFO, skid
  buffer, round-robin arbiter and clock-crossing handshake, the register unit's crossing under
  separate resets with a synchronizer latency model, the read DMA's ID free list and credit
  rule, the write DMA's stream slots, the queue QoS arbiter and the table credit of the token
  buffer and the encoder, each property also a concurrent assertion in the bound checkers (test
  plan, "Formal proofs"). A proof that is not proved (failed, undecided, or not decided within
  1,800 s of wall time) fails it.
- `make synth` (not part of CI): the OpenROAD flow's synthesis of the server configuration on
  ASAP7 and its slow-corner timing, with cells and RAM bits per unit (`doc/synthesis.rst`).
- `make pnr` (not part of CI): the stock OpenROAD flow's layout of the bring-up configuration
  unit by unit (`PNR_UNITS` selects units) at the slow and fast corners, failing on an unrouted
  net, a router DRC violation, a negative setup or hold slack or a report it cannot read
  (`syn/pnr_run.sh`, `syn/pnr_report.py`; synthesis page, "Layout").
- `make coverage`, `make mutants` (not part of CI, not yet run end to end: `doc/known_issues.rst`):
  the test list on Verilator coverage builds with the line, branch and cover-point report of
  `dv/coverage`; the deliberate test bugs of `dv/mutants/mutants.csv`, each applied to a copy of
  the tree and run against its test.
- `make soak` (not part of CI): the random top-level soak `tb_soak` on more seeds and rounds;
  `make test` runs its one short seed.

`.ci/run` of this tree on a clean clone (CI=true, empty HOME) took 19 min 9 s on an 8-core
machine that ran nothing else (21 min 49 s in another run): `make test` 750 passed and 10
expected failures (19 min 7 s, the server model's build 8.5 minutes of it), `make formal` 15 of
15 beside it, lint and elab clean. CI does not yet call `make coverage` or `make mutants`, so
the half-hour aim for all six targets is not shown (`doc/known_issues.rst`).

## Features in this release

- 64 ring queues (4 in bring-up) with per-queue enable, doorbell, QHEAD, MSI address and data;
  two priority classes with weighted round robin inside each (at descriptor fetch and at
  dispatch), drain and abort; descriptor fetch of up to four descriptors per burst with ring
  wrap; a shared 16-entry descriptor cache; descriptor validation; completion records in order
  per queue (up to 16 records and MSI writes of a queue in flight), written only after the job's
  data writes are durable, each followed by its MSI; queue error state on a descriptor-fetch,
  record or MSI write error with the wired interrupt `irq_o`.
- Read DMA: requester ports with a shared credit pool (a reserved minimum and a cap of bursts
  and reorder-buffer space per port), unaligned start and length, a skip into the source,
  4 KiB splits, INCR bursts of up to 8 beats, source gather lists, a reorder buffer that returns
  data in order per port, SLVERR/DECERR per command.
- Write DMA: writer ports packed to any destination alignment, 4 KiB splits, capacity cut with
  overflow flag, per-stream durable status with the B response, record and MSI ports served
  ahead of data.
- Compression: large jobs split into a conveyor of up to 2 x NUM_CLANES long contiguous
  segments by a fixed rule of length, `lanes` and `prime` (small jobs whole), each lane running
  up to two segments at once (the next one's reads and search start behind the previous one's,
  while its last block is encoded and placed), `2 x NUM_CLANES` job slots and `lanes` as a limit
  of the lanes a job holds at once; dictionary priming with up to 32 KiB of preceding
  bytes (the window on bring-up) at twice the search rate, the last 8 KiB of each later
  segment's prime read once and kept in an on-chip prime buffer for the earlier segment's
  search (prime forwarding); blocks closed on a taper counted back from each segment's end
  (zones of 8, 16, 24 KiB, then 32 KiB) so that a segment ends on a short block; CRC-32 and Adler-32 at
  32 B per cycle, combined over segments; match lanes with a 16-bank double-bank hash table,
  bank-indexed steering and counted drops, a two-deep chain, in-flight forwarding, a history
  RAM for extension to length 258 and distance 32768, greedy (fast) and one-position lazy
  (default) selection, and a high-ratio level (best: eight-slot hash chains searched in four
  passes per window at a quarter of the lane's rate, two-position lazy selection, nice and
  good-enough lengths in BEST_NICE and BEST_GOOD, a chain-depth event); token buffers with
  per-block histograms (8 tokens per cycle); a shared
  Huffman table builder (sort, length-limited canonical codes, run-length coded code lengths,
  exact stored/fixed/dynamic costs, `huff=auto` choice); encoders for fixed, dynamic and stored
  blocks with raw, zlib and gzip framing; ordered output of split jobs through per-lane holding
  buffers and, where the capacity leaves room, provisional writes to the destination moved into
  place by a compaction engine; early stop of a job whose output passes its capacity; AXI
  errors and aborts end the job's segments and drain their reads.
- Decompression: inflate lanes for raw, zlib and gzip streams with stored, fixed and dynamic
  blocks (two literals, or a length with its distance, per decode step), a copy engine with
  32 KiB history, header and trailer checks and every error with its code and bit offset;
  stateful jobs over a stream split at any byte, through a context record saved and restored
  by DMA.
- LZ4 block decompression (format code 3 with the descriptor's `fmt_hi`): a sequence parser
  beside the Deflate decoder on the inflate lanes, offsets up to 32,768 (far history, for
  offsets to 65,535, and LZ4 compression are not built: `doc/known_issues.rst`).
- Preset dictionaries (descriptor `flag_dict`, `dict_addr`, `dict_len` up to 32 KiB), both
  directions: compression primes segment 0 with the dictionary and writes zlib's FDICT and
  DICTID (its Adler-32, computed by the checksum unit); inflate loads it into the history
  (raw, and zlib with FDICT, whose DICTID is checked: `DICT_MISSING`, `DICT_MISMATCH`);
  gzip rejects one at validation (`DICT_GZIP`).
- Debug and performance unit: 48 64-bit counters (8 in bring-up) with event select over every
  unit's events (bytes, tokens, match-length bins, bank drops, stall causes, AXI read-latency
  bins, errors), snapshot, freeze, clear, load and the counter-overflow interrupt; a job trace
  record per completion to a ring in host memory; a 512-entry on-chip event trace (256 in
  bring-up) with triggers on queue, job ID or error; halt at a job or block boundary, block
  step, and debug reads of hash tables, histograms, code tables and histories while halted.
- `sw/`: register header and a small driver for the whole map (with the descriptor's
  dictionary fields).

Targets not met and tests that fail: `doc/known_issues.rst`.

## Measured results

Each figure is printed by the test named, run by `make test` (simulation cycles of the core
clock; fixed seeds), or by `make synth`.

| figure | server | bring-up | target | measured by |
|---|---|---|---|---|
| 4 KiB compress, lanes=1, huff=fixed, 100-cycle memory, doorbell to record | 947-949 cycles | 1463-1627 cycles | 1,200 (server) | `tb_compress_latency` |
| 4 KiB compress, lanes=1, huff=dynamic, 100-cycle memory, doorbell to record | 1653-2147 cycles | 2521-3311 cycles | 2,400 (server) | `tb_compress_latency_dyn` |
| 512 KiB mix, fast, prime 8K, lanes 4, 200-cycle memory, doorbell to record, huff=dynamic (6 segments server, 4 bring-up) | 24.30 B/cycle | 2.56 B/cycle | 27 (server) | `tb_compress_throughput` |
| the same: cycles from the last search input to the record; source bytes read against the forwarding rule's 524,288 | 1,540; 524,608 | 3,634; 524,368 | 1,200 (architecture's budget) | `tb_compress_throughput` |
| the same with huff=fixed | 24.70 B/cycle | 2.55 B/cycle | - | `tb_compress_throughput_fixed` |
| output size, 512 KiB mix, dynamic, lanes 4 prime 32K against lanes 1 | +0.14 % | -0.02 % | within 3 % | `tb_compress_size` |
| compression ratio on the 512 KiB mix (dynamic / fixed; zlib level 1 and 6) | 1.809 / 1.577; 1.949 and 2.121 | 1.769 / 1.532 | information | `tb_compress_throughput`, `_fixed` |
| one lane on 512 KiB, huff=fixed, fast, doorbell to record | 7.910 B/cycle (200-cycle memory) | 3.986 B/cycle (100-cycle memory) | lane 8 / 4 | `tb_compress_rate` |
| aggregate read rate, every compress lane streaming, 200-cycle memory | 31.90 B/cycle | 2.99 B/cycle | 95 % of 32 (server) | `tb_rd_throughput` |
| match lane alone, sustained | 8.000 B/cycle | 4.000 B/cycle | 8 / 4 | unit `tb_mlane_throughput` |
| match lane alone at level best, sustained, on the bench's hardest inputs (priming) | 2.000 (4.000) B/cycle | 1.000 (2.000) B/cycle | 2 / 1 | unit `tb_mlane_best_rate` |
| level best, 512 KiB mix, prime 8K, lanes 4, huff=dynamic, doorbell to record; per lane (its segments' bytes over their cycles) | 6.871 B/cycle; 2.051-2.104 B/cycle | 1.263 B/cycle; segments 0.645-0.998 | per lane 2 / 1 | `tb_compress_best_mix` |
| level best output size on that job against zlib level 6 / level 9 / this block's default level | 108.6 % / 108.8 % / 94.9 % | 113.1 % of level 6 | at most 105 % of level 6 (server) | `tb_compress_best_mix` |
| match lane priming (prime bytes per cycle, middle half of the prime) | 16.000 B/cycle (64.0 cycles per KiB) | 8.000 B/cycle (128.0-128.1 cycles per KiB) | twice the search rate | unit `tb_mlane_prime_rate` |
| table builder, full alphabets, huff=dynamic: latency / sustained | 757 cycles / 426.0 cycles per table | 764 / 426.1 | 400 / 512 | unit `tb_htb_rate` |
| table builder, huff=auto block that ends dynamic: request to end of result | - | 890 cycles | 400 | unit `tb_htb_rate` |
| inflate, zlib level-6 mix, both lanes busy, 200-cycle memory | 3.14 B/cycle per lane | - | 3 | `tb_inflate_throughput` |
| LZ4 block inflate, one 32 KiB job per lane, 200-cycle memory (offsets within 32 KiB) | 5.65 B/cycle per lane (both lanes) | 2.69 B/cycle (one lane) | 6 per lane on the 512 KiB mix (needs far history) | `tb_lz4_inflate` |
| inflate lane alone: level-6 text / binary | 5.40 / 3.55 B/cycle | same | - | unit `tb_ilane_rate_dynamic` |
| read DMA, one requester, 200-cycle latency | 32.00 B/cycle | - | 95 % of 32 | unit `tb_rdma_throughput` |
| NOP, doorbell to record, 100-cycle memory | 143 cycles | 149 cycles | - | `tb_nop_latency` |
| jobs per 1,000 cycles on one queue, 200-cycle write responses: NOP / 4 KiB compress | 37.83 / 4.00 | 10.12 / 0.95 | - | `tb_cmpl_pipelined` |
| throughput loss with every counter and both traces on: 512 KiB compress / inflate | 0.04 % / 0.08 % | - / 0.22 % | under 1 % | `tb_dbg_overhead` |
| slow-corner worst slack before placement, unit by unit (core clock), raw / with pre-placement buffer trees, under the present port constraints (minimum and maximum delays, driving cell, input slew, output load): csr, rdma, tokbuf, wdma, seg, dbg, htb | +1,092.4 / +1,092.4, +301.6 / +135.8, -1,251.5 (672 end points, one unbuffered read-address net with 96 macro loads) / +750.8, +875.4 / +772.9, +333.0 / +187.8, +651.1 / +415.7, +524.2 / +455.4 ps | - | >= 0 at 500 MHz | `AMP_UNIT=<unit> make synth` |
| the same, last runs under the earlier port constraints (one 40 % delay, no driving cell or load; not re-run): mlane (level best), enc, qm | +767.7 / +676.5, +436.2 / +523.8, +248.5 / +81.0 ps | - | >= 0 at 500 MHz | `AMP_UNIT=<unit> make synth` |
| the same, ilane, present port constraints: raw passes, buffered fails (the window head to itself through the symbol loop and the late shift) | +19.1 / -138.8 ps (0 / 48 end points) | - | >= 0 | `AMP_UNIT=ilane make synth` |
| layout, bring-up, register unit, under the present port constraints | - | fails: after the clock tree 152 end points (the input ports' boundary registers) fail hold at -147.5 ps and the flow's repair stops at its buffer limit at -88.8 ps; routed with that repair off: WC +906.6 / -136.6 ps, BC +1,054.4 / -72.7 ps setup / hold, 0 DRC, 0 unrouted nets | >= 0, 0, 0 | `make pnr PNR_UNITS=csr` (repair off: `SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1`) |
| the same under the earlier port constraints (no hold check at a port could fail): worst setup / hold slack at the slow and fast corners, DRC, unrouted nets | - | WC +904.9 / +64.9 ps, BC +1,054.2 / +30.7 ps, 0, 0 | >= 0, 0, 0 | `make pnr PNR_UNITS=csr` |
| register clock, register unit alone, present port constraints | +2,850.0 ps | - | >= 0 at 200 MHz | `AMP_UNIT=csr make synth` |

Cells and RAM bits per unit are on the synthesis page (`doc/synthesis.rst`); the whole design
has not been synthesized (its runs ran out of memory, or
were stopped by a memory guard, on a machine shared with other builds). The 500 MHz clock
(inflate lane), the 27 B/cycle compression target, the table builder's 400-cycle budget and
level best's size target are missed, and only one unit has been laid out: `doc/known_issues.rst`
gives the figures and causes. Figures of this tree's runs were measured on a machine shared with
other builds; cycle counts do not depend on it.

## Repository layout

`rtl/` (one folder per unit, shared definitions in `rtl/pkg`, common cells in `rtl/common`,
`.f` file lists), `dv/` (reference model, environment, checkers, tests), `doc/`, `syn/` (SDC,
flow settings and the `make synth` scripts), `lint/`, `sw/` (register header and a minimal
driver).
