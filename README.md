# Amphora-CDE

Deflate compression and decompression offload engine for server processors: raw Deflate, zlib
and gzip, compress lanes with hash-based match search, inflate lanes, 64 job queues, a 256-bit
AXI4 manager port for DMA and an AXI4-Lite register port. SystemVerilog RTL, a pyuvm/cocotb
testbench over Verilator and a Python reference model. The specification is in `doc/`
(reStructuredText; start at `doc/index.rst`).

## Block diagram

```
 AXI4-Lite --> [csr: AXI4-Lite | clock crossing | registers] --> queue registers
                                   |
 [qm: 64 queues, descriptor cache, dispatch, completion] --fetch--> [rdma] <-- AXI4 AR/R
    | compress jobs                    | decompress jobs              ^ in order per port
    v                                  v                              |
 [seg: scheduler, feeders, CRC-32/Adler-32] ==> [mlane x4: search + selector]
    --> [tokbuf x4] --> [enc x4: fixed Huffman, framing] --> [wdma] --> AXI4 AW/W/B
 [ilane x2: inflate + copy engine] ------------------------> [wdma]
 records and MSI writes (qm) -------------------------------> [wdma]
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
| reads / writes outstanding | 64 / 32 | 8 / 4 |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3.11.
`.ci/run` installs the Python packages (`dv/requirements.txt`) and runs the test command:

    make lint elab test

- `make lint`: Verilator `-Wall` and slang on both configurations (waivers in `lint/*.vlt`,
  each with its reason), Verible format check of every SystemVerilog file.
- `make elab`: slang's undriven-net and unassigned-variable checks, then Yosys elaboration of
  both configurations: no latch but the clock-gate cell's, no combinational loop, no multiply
  driven net.
- `make test`: pytest over the reference-model self-tests (`dv/model/tests`), the unit benches
  (`dv/tests/units/{rdma,wdma,mlane,ilane}`) and the top-level tests (`dv/tests/top`), on fixed
  seeds, with the bound assertion checkers of `dv/sva` compiled in. Tests in the known-issues list
  (`doc/known_issues.rst`, `dv/known_failures.csv`) run and report as expected failures.

## Features in this release

- 64 ring queues (4 in bring-up) with per-queue enable, doorbell, QHEAD, MSI address and data;
  descriptor fetch of up to four descriptors per burst with ring wrap; a shared 16-entry
  descriptor cache; descriptor validation; completion records in order per queue, written only
  after the job's data writes are durable, each followed by its MSI; queue error state on a
  descriptor-fetch, record or MSI write error with the wired interrupt `irq_o`.
- Read DMA: requester ports with credits (a fixed share of bursts and reorder-buffer space
  each), unaligned start and length, 4 KiB splits, INCR bursts of up to 8 beats, source gather
  lists, a reorder buffer that returns data in order per port, SLVERR/DECERR per command.
- Write DMA: writer ports packed to any destination alignment, 4 KiB splits, capacity cut with
  overflow flag, per-stream durable status with the B response, record and MSI ports served
  ahead of data.
- Compression (NOP, COMPRESS): each job whole on one free lane; feeder at any source alignment;
  CRC-32 and Adler-32 at 32 B per cycle; match lane with a 16-bank double-bank hash table,
  bank-indexed steering and counted drops, a two-deep chain, in-flight forwarding, a history
  RAM for extension to length 258 and distance 32768, greedy (fast) and one-position lazy
  (default) selection; ping-pong token buffers with cut-through for fixed Huffman;
  fixed-Huffman encoder with raw, zlib and gzip framing; output capacity and AXI errors reported
  in the record. `huff=dynamic` and `huff=auto` complete with an unsupported status.
- Decompression (DECOMPRESS): inflate lanes for raw, zlib and gzip streams with stored and
  fixed-code blocks, two-level lookup tables, a copy engine with 32 KiB history, header and
  trailer checks and every error with its code and bit offset. Dynamic blocks and stateful
  jobs complete with an unsupported status.

Not built yet, targets not met and tests that fail: `doc/known_issues.rst`.

## Measured results

Each figure is printed by the test named, run by `make test` (simulation cycles of the core
clock; fixed seeds).

| figure | server | bring-up | target | test |
|---|---|---|---|---|
| 4 KiB compress, lanes=1, huff=fixed, 100-cycle memory, doorbell to record | 931-933 cycles | 2195-2257 cycles | 1,200 (server) | `tb_compress_latency` |
| one lane on 512 KiB, huff=fixed, level fast, doorbell to record | 7.912 B/cycle (200-cycle memory) | 2.242 B/cycle (100-cycle memory) | lane 8 / 4 | `tb_compress_rate` |
| match lane alone, sustained | 8.000 B/cycle | 4.000 B/cycle | 8 / 4 | unit `tb_mlane_throughput` |
| inflate, fixed-code level-6 mix, both lanes busy, 200-cycle memory | 1.91 B/cycle per lane | 1.92 (one lane) | 3 on dynamic level-6 streams (not measurable) | `tb_inflate_throughput` |
| inflate lane alone: stored / fixed text / literals only / runs | 15.98 / 3.404 / 1.000 / 12.80 B/cycle | same | - | unit `tb_ilane_rate_stored`, `tb_ilane_rate_fixed` |
| read DMA, one requester, 200-cycle latency | 32.00 B/cycle | - | 95 % of 32 | unit `tb_rdma_throughput` |
| write DMA, one port, 200-cycle B latency | 32.00 B/cycle | - | - | unit `tb_wdma_throughput` |
| NOP, doorbell to record, 100-cycle memory | 142 cycles | 148 cycles | - | `tb_nop_latency` |

The 27 B/cycle compression target, the dynamic-Huffman 4 KiB target, the lanes=4 output size
and the 500 MHz clock are not measured yet; `doc/known_issues.rst` lists them with the two
tests that miss their figure (`tb_rd_throughput` on server, `tb_compress_rate` on bring-up).
A full `.ci/run` took about 15 minutes on an 8-core machine.

## Repository layout

`rtl/` (one folder per unit, shared definitions in `rtl/pkg`, common cells in `rtl/common`,
`.f` file lists), `dv/` (reference model, environment, checkers, tests), `doc/`, `syn/` (SDC),
`lint/`, `sw/` (register header and a minimal driver).
