Synthesis and timing (``make synth``)
=====================================

``make synth`` synthesizes the server configuration (the parameter defaults of ``amp_top``) with
the OpenROAD flow scripts on ASAP7 and times the netlist at the slow corner. It is not part of
``make ci``. This page describes the flow, the constraints and the figures it measured.

Flow
----

- ``syn/config.mk``: the flow settings. Front end ``SYNTH_HDL_FRONTEND = slang`` on the file
  list ``rtl/top/amp_top.f``, ``SYNTH_ARGS = -noabc``, an empty ``ADDER_MAP_FILE``,
  hierarchical synthesis (``SYNTH_HIERARCHICAL = 1``, modules above 1,000 gate equivalents
  kept) so that cells are counted per unit, ``CORNER = WC`` (``CORNERS = WC BC`` for a later
  layout), ``MACRO_PLACE_HALO = 2 2``.
- RAMs: with ``AMP_ASAP7_MACROS`` defined (only in this flow) the wrappers ``amp_ram_1p`` and
  ``amp_ram_1r1w`` build every array over 4,096 bits from the ASAP7 fake macros, listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``; ``SYNTH_MEMORY_MAX_BITS = 4096`` makes the flow
  refuse any larger flop array. ``amp_ram_1p`` tiles one single-port SRAM macro type, the one
  that wastes the fewest bits for the array (of 2048 x 39, 256 x 256, 256 x 128, 256 x 64,
  256 x 34, 128 x 64, 512 x 8); ``amp_ram_1r1w`` tiles the 128 x 64 register file (one read,
  one write port). Tiles of one row share the address, the high address bits pick the row, and
  a registered row index selects the read data. The behavioural models are unchanged for
  simulation, lint and ``make elab``.
- ``syn/run_synth.sh`` runs the flow's ``synth`` step, then ``syn/sta.tcl`` through the flow's
  ``run`` target (the flow's libraries for the corner), then ``syn/synth_report.py``, which
  prints cells and RAM macro bits per unit, the worst slack per clock, the crossing exceptions
  and the worst paths. A report section that is missing or a line it cannot read fails the
  target. ``AMP_UNIT=<unit> syn/run_synth.sh [build folder]`` synthesizes one unit alone
  through its flat-port top ``syn/amp_syn_<unit>.sv`` (same config and SDC), with the server
  parameters and, for the DMA units, the port map and credit shares of ``amp_top``; a repeated
  unit once: ``csr`` (both clocks), ``qm``, ``rdma``, ``wdma``, ``seg``, ``mlane`` (one match
  lane), ``tokbuf`` (one token buffer), ``enc`` (one encoder), ``htb``, ``ilane`` (one inflate
  lane with its copy engine), ``dbg``. These tops register every port once, the reset
  included (``csr``: each port in its own clock domain), so that a unit's paths are timed from
  and to flops as at the top level, not against the 40 % I/O budget; each interface is one
  input and one output vector in the order of its modport. They are for timing only and are
  never simulated. ``syn/lint_tops.sh`` lints them (slang, Verilator ``-Wall`` with the
  waivers of ``lint/`` and ``syn/syn.vlt``, Verible), which ``make lint`` does not.
- The summary lists the worst 2,000 end points (one path each) grouped by start and end
  register, bit indices dropped, with the logic levels (cell outputs between start and end
  point) of each group's worst path, and every failing end point by unit instance.
- ``syn/sta.tcl`` times two views: *raw*, the netlist as synthesized, and *buffered*, after the
  resizer's pre-placement repair (``repair_design -pre_placement``: buffer trees on
  high-fanout and overloaded nets, gate sizing) on the netlist in memory, nothing written back.
  Neither has wire loads. A path that fails raw but not buffered fails for want of a buffer
  tree, which placement builds; one that fails in both has too much logic for the cycle.
- Resets: ``amp_top`` loads one reset register per unit (per lane for the lane units) from the
  core reset synchronizer; each unit's ``rst_ni`` is its register ANDed with the synchronized
  reset, so that assertion reaches the units in the same cycle as the synchronizer's output and
  release one ``core_clk`` cycle later. The synchronizer's net then has about 40 loads (the
  registers and gates) instead of every flop of the domain, and each unit's reset net starts
  at a gate of its own, which placement buffers on its own. The registers carry ``keep``: they
  have the same input, and Yosys would otherwise merge them into one flop (checked on a small
  design with the same Yosys and front end, not yet in a whole-design run). The report counts
  paths from the synchronizer, from a reset register or from a unit run's reset port apart.
- Timing before placement: the setup checks of each clock's path group (register data pins,
  macro input pins, output ports) at the slow corner. Recovery and removal checks of the reset
  synchronizers are not reported, as the reset nets are not buffered before placement; nor is
  any other net, so high-fanout nets (stage enables, resets) are timed without a buffer tree.

Constraints (``syn/amp_top.sdc``)
---------------------------------

- ``core_clk`` 2,000 ps on ``core_clk_i``, ``reg_clk`` 5,000 ps on ``reg_clk_i``, asynchronous
  groups with ``-allow_paths``: the crossings stay timed, so the exceptions below apply. A
  crossing they do not name is timed as if the clocks were related (1,000 ps at the closest
  edges); timing does not find a crossing outside the common cells. Hold is not checked between
  the two clocks.
- Synchronizer first stages (``sync_q[0]`` of ``amp_cdc_sync``, in ``amp_cdc_handshake`` and
  ``amp_csr_rst_hs``): maximum delay of one destination period, data path only.
- Bundled data of ``amp_cdc_handshake`` (request data register to ``core_clk``, response data
  register to ``reg_clk``): maximum delay of one destination period, data path only. The
  receiving side uses the data no earlier than three of its clock edges after it captures the
  toggle, and the toggle path is bounded the same way, so the data are settled before use.
- Every port but the clocks, resets included, as if a flop on the other side launched or
  captured it on the same clock edge: input delay ``-max`` 40 % of the period and ``-min`` 0
  (so a short input path is checked for hold); output delay ``-max`` 40 % of the period and
  ``-min`` -25 ps (the receiving flop's hold time, ASAP7 ``DFFHQNx1``, rounded up); inputs
  driven by the platform's ``BUFx2_ASAP7_75t_R`` with a 40 ps slew at its input; outputs loaded
  with 4 fF (a flop input and its wire, the platform's ABC load rounded up). The register
  unit's top (``amp_syn_csr``) gets the two clocks, the asynchronous groups and the crossing
  exceptions above; its AXI4-Lite ports are in ``reg_clk``, its other ports in ``core_clk``.

Storage
-------

Every RAM wrapper instance of the server configuration at commit b64823f, with the depth and
width that slang elaborates (``slang --top amp_top -f rtl/top/amp_top.f -D AMP_ASAP7_MACROS
--ignore-unknown-modules --ast-json``, the wrappers' ``DEPTH`` and ``WIDTH`` read from its
output), and the macros that the
wrappers' mapping rule (*Flow*) gives for each: ``fakeram7_256x34`` for the hash table copies
(``amp_ram_1p``), the ``fakeregfile_128x64`` register file for every ``amp_ram_1r1w`` over
4,096 bits; "flops" for an array of at most 4,096 bits. The macro counts agree with the unit
runs below (match lane 324, read DMA 16, token buffer 256 before its packed rows, encoder 41,
queue manager 10, write DMA 60, segment unit 640, debug unit 4). Array bits are the wrappers'
``DEPTH x WIDTH``; macro bits the capacity of the macros that hold them.

Per compression lane (four lanes):

==========================  ===============================  ==========  ===================
array                       organisation                     array bits  macros (macro bits)
==========================  ===============================  ==========  ===================
hash table (``mlane``)      32 x 256 x 275 (two copies of    2,252,800   288 x 256x34
                            16 banks), ``amp_ram_1p``;                   (2,506,752)
                            12,288 flops (newest, live,
                            epoch parity)
history (``mlane``)         4 x 1,032 x 64                   264,192     36 (294,912)
token buffer (``tokbuf``)   4,096 x 192 (rows of eight       786,432     96 (786,432)
                            tokens, both halves of 16K)
code tables (``enc``)       literal/length 8 x 572 x 19      86,944      40 (327,680)
                            (a double-buffered table per
                            token slot); distance
                            8 x 60 x 19 in flops (9,120);
                            header 128 x 64                  8,192       1 (8,192)
holding buffer (``seg``,    4,096 x 263 (32 data bytes,      1,077,248   160 (1,310,720)
placement, per lane)        count, last)
lane total                                                   4,475,808   621 (5,234,688)
==========================  ===============================  ==========  ===================

Per inflate lane (two lanes):

==========================  ===============================  ==========  ===================
array                       organisation                     array bits  macros (macro bits)
==========================  ===============================  ==========  ===================
history (copy engine)       2 x 1,024 x 128 (even and odd    262,144     32 (262,144)
                            16-byte rows)
literal/length, first       2 copies x 2 halves x 512 x 26   53,248      16 (131,072)
level
literal/length, second      288 x 26                         7,488       3 (24,576)
level
distance tables, code       64 x 26, 32 x 26, 320 x 4        3,776       flops
lengths
loop tables                 1,024 x 7 and 64 x 6 (flops,     7,552       flops
                            not RAM wrappers)
lane total (RAM wrappers)                                    326,656     51 (417,792)
==========================  ===============================  ==========  ===================

The inflate lane's rows are those of its history kept in aligned 16-byte rows (inflate lane
page, "Copy engine"), later than the commit named above: the same wrapper rule on the two
1,024 x 128 RAMs (8 x 2 register-file macros each). Before it the history was 16 byte-wide
banks of 2,048 x 8 in 256 macros (2,097,152 macro bits, an eighth used), 275 macros and
2,252,800 macro bits per lane.

Shared units:

==========================  ===============================  ==========  ===================
array                       organisation                     array bits  macros (macro bits)
==========================  ===============================  ==========  ===================
read DMA reorder buffer     512 x 256 (64 bursts x 8 beats)  131,072     16 (131,072)
read DMA per port           14 output FIFOs 8 x 266, 14      36,344      flops
                            burst queues 17..23 x 24
write DMA port buffers      12 x 16 x 288                    55,296      60 (491,520)
descriptor cache (``qm``)   16 x 512; entry state 16 x 144   8,192       8 (65,536)
                            and 16 x 176 in flops
MSI table (``qm``)          64 x 78; ring table 64 x 42 in   4,992       2 (16,384)
                            flops
table builder               frequencies 2 x 120 x 120,       28,800      4 (32,768)
                            ranks 2 x 948 x 9                17,064      16 (131,072)
event trace (``dbg``)       512 x 64                         32,768      4 (32,768)
==========================  ===============================  ==========  ===================

Whole design, by the wrapper rule: 4 x 621 + 2 x 51 + 110 = 2,696 macros (3,336 with the
token buffer's former eight 4,096 x 24 banks per lane, 256 macros at 38 % of their bits, and
3,784 with the inflate history's former 16 byte-wide banks, 256 macros per lane at an eighth of
their bits). The token buffer's row of eight 24-bit tokens is exactly three 64-bit columns of
the register file: 32 rows of tiles x 3 columns = 96 macros per lane, every bit used (bring-up:
2,048 x 96, 16 x 2 = 32 macros per lane at 75 %, against 64 for its four 2,048 x 24 banks);
counted from the wrapper's rule, not confirmed by a synthesis run.
The segment unit's holding buffer is now eight groups of 512 x 263 per lane with their own
address registers (segment unit page), 160 macros per lane as before by the same rule, which
the segment unit's run of commit 9e669f3 confirms (640 macros, *Unit runs*); the whole-design
count is not confirmed by a synthesis run of this tree. The register-file macro is 128 x 64,
so narrow or shallow arrays fill a fraction of their macros: the write DMA's 16-entry port
buffers 11 % (4,608 bits,
just over the 4,096-bit limit, in five macros each), the descriptor cache's 16 rows an eighth.
The match lane's page gives the hash table's layout and why each field
has its width (275-bit buckets; before the cut 322 bits, 2.64 Mbit per lane). The holding
buffer is four windows of output (``4 * CWIN_BYTES / 32`` beats), the largest array of a
lane after the hash table.

Figures
-------

Unit runs
~~~~~~~~~

Each unit alone through its registered flat-port top, one run at a time on a copy of the tree at
the commit named, ``AMP_UNIT=<unit> NUM_CORES=2 syn/run_synth.sh build/synth/<unit>`` (the steps
of ``make synth``: the flow's synthesis, ``syn/sta.tcl`` at the slow corner, then
``syn/synth_report.py``), 2026-12-19, on a machine shared with a whole-design run and other
builds. Cells are the unit's own (macros count as cells); the boundary registers of the top are
counted apart. Slack is setup, data pins only, before placement, without wire loads or buffer
trees; levels are the logic levels of the path. Wall time and peak memory are those of the
whole command (``/usr/bin/time -v``).

Summary (``core_clk`` setup slack before placement; the last run of each unit, with the port
constraints it was made under: *present* as in *Constraints*, *earlier* one delay of 40 % of
the period, minimum and maximum alike, on every port and no driving cell, input slew or load;
details and worst paths per unit below):

==========  =======  ========  =======  ======  ================  ========  ===================
unit        commit   ports     cells    macros  raw worst slack   raw       buffered worst
                                                                  failing   slack, failing
==========  =======  ========  =======  ======  ================  ========  ===================
``csr``     2777ad3  present   1,382    0       +1,092.4 ps       0         +1,092.4 ps, 0
``rdma``    5baec54  present   356,782  16      +301.6 ps         0         +135.8 ps, 0
``mlane``   0ec856f  earlier   327,049  324     +728.4 ps         0         +734.0 ps, 0
``tokbuf``  5baec54  present   137,588  96      -1,251.5 ps       672       +750.8 ps, 0
``enc``     4c32649  earlier   101,157  41      +436.2 ps         0         +523.8 ps, 0
``qm``      cd7adb6  earlier   142,071  10      +248.5 ps         0         +81.0 ps, 0
``wdma``    5baec54  present   155,845  60      +875.4 ps         0         +772.9 ps, 0
``seg``     5baec54  present   329,073  644     +333.0 ps         0         +187.8 ps, 0
``dbg``     5baec54  present   107,853  4       +651.1 ps         0         +415.7 ps, 0
``htb``     5baec54  present   442,300  12      +524.2 ps         0         +455.4 ps, 0
``ilane``   0ceb6ea  present   339,172  51      +19.1 ps          0         -138.8 ps, 48
==========  =======  ========  =======  ======  ================  ========  ===================

Runs under the present constraints (2026-12-21): ``AMP_UNIT=<unit> NUM_CORES=2 syn/run_synth.sh
<build folder>`` under ``/usr/bin/time -v`` on a copy of the tree at commit 5baec54 (the
constraints of *Constraints*, the RTL of the units as at their rows above or later), two runs at a
time beside other builds and simulations (load average 30 to 55 on 8 cores); the register unit
``AMP_UNIT=csr NUM_CORES=2 make synth`` on a copy of commit 2777ad3 (its crossing's reset mend);
the inflate lane on clones of commit 2774db5 and of commit 7888128 (the RTL of 0ceb6ea), one after
the other, beside three top-level model builds and simulations (load average 2 to 11). These runs
time setup only, so of the new port constraints only the driving cell, the input slew and the
output load change their figures (the minimum delays are checked by the layout's hold analysis,
*Layout*). Cells are the unit's own, then the boundary registers of its top:

==========  ================  ======  ============================  =====================  =========
unit        cells; boundary   macros  raw worst slack, failing       buffered               wall,
                                                                     worst slack,           peak
                                                                     failing                memory
==========  ================  ======  ============================  =====================  =========
``csr``     1,382; 1,187      0       ``core_clk`` +1,092.4 ps,      the same; crossings    57 s,
                                      ``reg_clk`` +2,850.0 ps,       +1,357.0 ps            0.33 GB
                                      crossings +1,383.9 ps; 0
``tokbuf``  137,588; 1,046    96      -1,251.5 ps, 672               +750.8 ps, 0           14 min,
                                                                                            0.95 GB
``wdma``    155,845; 5,075    60      +875.4 ps, 0                   +772.9 ps, 0           8 min,
                                                                                            1.02 GB
``seg``     329,073; 12,742   644     +333.0 ps, 0                   +187.8 ps, 0           28 min,
                                                                                            1.93 GB
``dbg``     107,853; 4,887    4       +651.1 ps, 0                   +415.7 ps, 0           12 min,
                                                                                            0.83 GB
``htb``     442,300; 914      12      +524.2 ps, 0                   +455.4 ps, 0           below
``rdma``    356,782; 6,047    16      +301.6 ps, 0                   +135.8 ps, 0           25 min,
                                                                                            1.91 GB
``ilane``   339,172; 2,412    51      +19.1 ps, 0                    -138.8 ps, 48          27 min,
                                                                                            1.81 GB
==========  ================  ======  ============================  =====================  =========

- Register unit: the worst ``core_clk`` paths are the boundary registers to the output ports
  (+1,092.4 ps against +1,102.0 ps before, the 4 fF load), then the input ports to the boundary
  registers (+1,179.4 ps: 800 ps of input delay and the driving buffer); inside the unit
  +1,398.9 ps (``u_regfile/cycle_hi_q`` increment, 9 levels); the crossing exceptions' worst end
  point the request data register to the register file's read data (``u_cdc.dst_req_data_o``
  to ``u_regfile/rsp_rdata_o``).
- Token buffer (the packed rows of eight tokens, 96 register-file macros instead of 256): the
  raw view fails on 672 end points, all from the read row register ``u_pp/dr_row_q`` to the
  read address pins of the 96 macros (1 level: one unbuffered net with 96 macro loads); the
  buffered view passes, so these paths want the buffer tree that placement builds; the next
  raw paths meet timing by +845.0 ps and more. Buffered worst path: the debug read address
  ``dbg_in_q`` to the histogram read data ``u_hist/hist_rd_data`` (31 levels).
- Write DMA: worst path (both views) a port's packer residue ``u_pack/rem_q`` to its stream
  status ``u_sts/pend_q`` (27 levels buffered).
- Segment unit: worst paths a feeder's ``dp_q`` to its prime-buffer read word
  ``u_pbuf_rd/w_q`` (34 levels raw, 51 buffered), then the scheduler's ``slot_rderr_q`` to the
  feeders' prime-buffer reads (+348.2 ps raw) and the split's ``seg_cnt_o`` to ``mul_hi_q``
  (+268.5 ps buffered). 329,073 cells against 244,807 at 9e669f3; 644 macros, the 640
  register files of the holding buffers and the prime buffer's four 256 x 256 SRAM macros,
  which came between; the cell difference is not broken down here.
- Debug unit: 107,853 cells against 263,765 at b64823f, the event bus and the counters' selects
  built for the used entries only (*Debug and performance unit* below); worst path the event
  trace's ``u_tevt/slot_valid_o`` to the trace input queue ``u_trace/q_mem_q`` (26 levels raw,
  38 buffered).
- Table builder: the flow's synthesis step ran to its end (started 00:25, netlist at 01:34;
  Yosys 1 h 9 min at a peak of 3.26 GB, its own log); the run was then stopped in its timing
  step by the memory guard (the machine's available memory under 3 GB). The timing and report
  steps of ``syn/run_synth.sh`` (the flow's ``run`` target with ``syn/sta.tcl``, then
  ``syn/synth_report.py``) were run again on that synthesis result after three more such
  stops: 12 min 45 s, 2.53 GB. Worst path in both views the cost stage's start
  (``p_valid_q``, ``c_busy_q``) to the cost scan's ``len2_q`` (33 levels raw, 37 buffered);
  then the cost scan's ``x2_q`` to ``p_data_q`` and ``p_fix_q`` (+635.0 ps raw, +465.9 ps
  buffered). 442,300 cells against 462,276 at 0890694.
- Read DMA (started again after a first start that the memory guard stopped after 2 min):
  worst path in both views the shared credit count ``u_idfree/shared_use_q`` to itself
  (31 levels raw, 43 buffered), then to the splitters' ``cur_beat_q`` (+427.3 ps raw,
  +340.4 ps buffered). 356,782 cells against 378,426 at b64823f (the ports without gather walk,
  *Read DMA* below, among the changes since).
- Inflate lane (commit 0ceb6ea: the framing parser's read-error cut, the context save held
  until the table builder is idle, the fixed build's counts as constants): raw view +19.1 ps, no
  failing end point, worst path the window head ``u_bitrd/head_q`` to itself (44 levels);
  buffered view -138.8 ps, 48 failing end points, all the window head to itself (58 levels),
  the symbol loop and the window's late shift as in the run of b033aa0 below; the next end
  points (decoder flops, the count's flag) meet it by +8.5 ps and more. Yosys 20 min at
  0.88 GB. The same command on commit 2774db5, before those changes: 339,106 cells, raw
  +29.9 ps (0), buffered -102.0 ps on 55 end points (48 the window head, 7 decoder flops and the
  count), 28 min 43 s, 1.81 GB. None of the changes is on these paths; the difference of the two
  runs is not broken down here.
- Not finished under the present constraints, so its row above is of the earlier ones: the
  match lane (stopped by the memory guard 13 min after its start, in synthesis; not started
  again). The encoder and the queue manager were not started.

Table builder (``AMP_UNIT=htb``, commit b64823f, the sorter array packed): Yosys was ended by
signal 9 after 21 min, at a peak of 5.1 GB, in the optimisation after technology mapping,
when the machine's 23 GB were used up by other builds (the buffered timing of the encoder,
0.7 GB, ran alongside it); no netlist, no figures. It was not started again, as the time left
did not cover the 47 min or more that an earlier run spent in ABC on the sorter.

Table builder (``AMP_UNIT=htb``, commit 0890694, the sorter's one-hot select): ``AMP_UNIT=htb
NUM_CORES=2 nice make synth BUILD=build/htb`` under ``/usr/bin/time -v``, started 2026-12-20
01:57 on a machine with a load average of 30 to 40 (other helpers' builds, simulations and
synthesis runs). Yosys reached the flow's final ABC mapping at 02:20 and had mapped every other
modules of the unit before it by then; ABC's mapping of the array (``amp_htb_pq`` of the front
end, 437,188 gates in) ended between 03:18 and 03:27, after 59 to 67 min. The flow's synthesis
step ended after 1 h 34 min of Yosys at a peak of 3.86 GB (its own log): 462,276 cells for
``amp_syn_htb`` (63,384.7 um2), of which the array holds 243,675 (30,346.0 um2, 48 % of the
area), and 12 register-file macros (``fakeregfile_128x64``, the flow's cell statistics).
``syn/sta.tcl`` at the slow corner (its output file; the run's ``syn/synth_report.py`` summary
was not read), raw view: worst slack +662.4 ps,
0 failing end points; the worst path from the cost scan's ``x2_q`` to its ``p_fix_q`` (23
levels); of the 1,979 worst end points listed, 1,818 are paths from the array's cells to the
leaf banks of ``u_rank`` (flop arrays), the worst +768.7 ps (25 levels); no path inside the
array is among them (all above +806.6 ps). Buffered view (ended 03:47, 2 h 50 min after the
start): +446.0 ps, 0 failing end points, the same cost-scan path (34 levels). The
machine's available memory did not fall below 4.7 GB during the run (sampled every 20 s).

Where the table builder's logic goes, counted on the RTL (Yosys ``read_slang --keep-hierarchy``,
``proc``, ``opt -fast``, ``memory -nomap``, ``stat -width`` of ``amp_syn_htb``: word-level cells
weighted by their width, before any bit-level optimisation), commit 44a9c2f: of 550,775
weighted bits, the front end's sort and tree array ``amp_htb_pq`` (316 cells) holds 426,169
(77 %): 11,440 flop bits, 44,911 bits of compares and adds, and 369,818 bits of multiplexers,
about 32 two-input multiplexers per cell bit. Each cell's next state is a priority chain over
up to nine sources (for each of the four insert slots the new leaf or the old cell ``t`` below,
then the merge's shift by one or two and ``P``), written as a loop with a found flag; the
rest of the builder (back end 41,820, cost stage 37,188, the two code-length arrays of 19 cells
12,041 each) is small beside it. The array is one kept module; that it is where the earlier
runs spent their 21 to 47 minutes and 5.1 GB is inferred from this count, not measured per
module. The unit was not run again (the synthesis slot went to the inflate lane). Candidates (the first is built, next paragraph): the cell's
source as a one-hot select formed from the compare vectors (the sources are exclusive by the
array's order, so an AND-OR of nine 36-bit sources replaces the chain), fewer insert slots
per cycle (two: half the compares and sources, about 80 cycles more per full histogram against
the builder's budget of 900 cycles), or a RAM-based merge of sorted runs of four (one RAM access
per stage, about log2(316 / 4) passes, which the budget allows only with a multi-way merge).

From commit 0890694 the array's next state is a one-hot select (table builder page, "Sort and
tree: one array of cells"): per cell an AND-OR of eleven 36-bit sources (four insert slots, the cells 1 to 4
below, the cells 1 and 2 above, ``P``), the selects formed from the compare vectors, the
enables independent of the merge's choice; the builder's cycles are unchanged (the unit bench's
figures, table builder page). The same count at commit dad746a (the priority chain) and at
0890694 (the one-hot select): the whole unit 566,207 and 428,913 weighted bits, the array 435,355 (77 %) and 304,635 (71 %), its
multiplexers 381,235 and 13,291, its AND and OR cells 11,029 and 248,256, compares and adds
31,651 and 31,648, flops 11,440. A weighted bit of a multiplexer is about three two-input gates
and one of an AND or OR one, so the count understates the change. In the flow's run below
Yosys handed ABC 437,188 gates for the array.

The buffered view can be worse than the raw one (queue manager, read DMA, debug unit): its
buffer trees add delay on the paths they serve, while the raw view times the same nets with
slow edges but no buffers. Neither view has wire loads.

The inflate lane row is the lane's own unit run at commit 78d4d76 with the same command (build
folder of its own), before and after its loop pipeline in the inflate lane page ("Pipeline and
timing"): 195,311 cells and -1,132.6 ps with 10,044 failing end points at 0ec856f, -328.1 ps (265)
at a48e7c0, -112.0 ps (57: the framing parser's state, the bit count and the window head register,
from the window head through the decoder's step logic) at 78d4d76; its buffered view was not run.
The lane's timing changes against those end points and its history in 16-byte rows (inflate lane
page) came later; their run at commit 44a9c2f (``AMP_UNIT=ilane NUM_CORES=2 syn/run_synth.sh
build/synth/ilane`` on a copy of the tree, started 2026-12-19 21:51, the flow's synthesis 1 h 28 min
of Yosys at 0.9 GB on a machine with a load average near 30): 327,087 cells in the lane (2,412 in
the boundary registers), 51 macros (417,792 macro bits, as the wrapper rule gives, *Storage*). Raw
view: worst slack -558.0 ps, 580 failing end points, every one from the bit reader's count
``u_bitrd/vcnt_q``: the window head register ``head_q`` (48, worst -558.0 ps, 56 levels), the bit
buffer ``bb_q`` (254, -414.5 ps), the count itself (5, -372.6 ps), the input buffer's registers
``u_inbuf`` (266, -183.9 ps), the lane's ``state_q`` (-148.7 ps) and one boundary register (575 end
points listed by the failing-path search of ``syn/sta.tcl``, 580 by its count). The worst path: the
count's compare with the bits a step needs (a carry chain, to 631 ps), the decoder's step and
consumption (``u_dec``, to 1,178 ps), then the bit buffer's shift select and multiplexers. Of the 57
end points of 78d4d76 the framing parser's state and the decoder's flops no longer fail; the window
head and the bit count still do, now from the count's compare. The fix belongs to the lane: the
bits-present decisions taken from registered compares of the count (formed from the count's next
value in the cycle before), so that the decoder's gating starts at a flop; not built. Buffered view:
-889.8 ps, 693 failing end points: the same groups from ``vcnt_q`` (75 levels with the buffers; the
input buffer's registers -425.0 ps) and 115 from the window head ``head_q`` to the decoder's end
record ``rec_q`` and state flops (worst -89.4 ps, 51 levels). The paths fail in both views, so they
have too much logic for the cycle, not only unbuffered nets. Whole command 1 h 36 min of wall time,
1.8 GB at the peak. The row above is the run of commit 24e92ab, after the bits-present decisions
were made registers (inflate lane page, "Pipeline and timing": the count ``bcnt_q`` and its flags
formed in the cycle before, the bit buffer's shifts by registered amounts, the end record's offset
after its capture), with the same command in a build folder of its own (``AMP_UNIT=ilane NUM_CORES=2
make synth`` on a copy of the tree, started 2026-12-20 01:45, the flow's synthesis 1 h 32 min of
Yosys at 0.9 GB, load average 27 to 37): 322,228 cells in the lane (2,412 in the boundary
registers), 51 macros (417,792 macro bits). Raw view: worst slack -78.9 ps, 48 failing end points,
all the window head ``head_q`` to itself (45 levels): the dynamic header decoder's code-length
symbol match and its consumption (``u_dhdr``, to 1,328 ps), the decoder's join of the consumptions
(to 1,499 ps), then the late shift's select buffers and multiplexers (to 2,054 ps); the count
register and its flags meet it (+29.6 ps and more), the bit buffer, the input buffer and the lane's
state no longer fail. Buffered view: -253.0 ps, 62 failing end points, all from ``head_q``:
``head_q`` itself (48, 59 levels), decoder flops (state, step and end flags, 8, worst -129.3 ps),
the count and its flag (4, -38.4 ps) and the end record (2, -15.6 ps). Whole command 1 h 44 min of
wall time, 1.8 GB at the peak. The row above is the run of commit b033aa0, the dynamic header's
code-length symbol in two cycles (inflate lane page, "Dynamic header": the match registers the
symbol's decision, the take consumes it a cycle later), with the same command (``AMP_UNIT=ilane
NUM_CORES=2 syn/run_synth.sh build/synth_ilane`` in the tree, under ``/usr/bin/time -v``, started
2026-12-20 09:12, ended 10:21; the flow's synthesis 1 h 1 min of Yosys at 0.85 GB, its own log; load
average 40 to 65 at the start). A first start of the same command at 07:59 ended after 1 h 12 min
with Yosys reporting "ABC failed with status F" in the mapping of the lookup tables
(``amp_ilane_lut``), while the machine's memory was used up by other builds (162 MB free); no
netlist, not analysed further. 328,085 cells in the lane (2,412 in the boundary registers), 51
macros (417,792 macro bits). Raw view: worst slack +52.6 ps, no failing end point; the worst path
the window head ``head_q`` to itself (48 end points, 43 levels) through the symbol loop: the
loop-table read in ``u_lut`` (to 758 ps), the loop's selection, step and consumption (``u_loop``, to
1,363 ps), the decoder's OR of the consumptions (to 1,402 ps), then the window's late shift.
Buffered view: -138.6 ps, 52 failing end points, all from ``head_q`` through the symbol loop:
``head_q`` itself (48, 58 levels: the table read to 772 ps, the loop to 1,442 ps, the OR to 1,467
ps, then the late shift's select buffer trees and multiplexers to 2,117 ps), three decoder flops
that Yosys renamed (worst -79.2 ps, 56 levels, through the loop's step into the decoder's next-state
logic) and the end flag ``end_pend_q`` (-2.6 ps); the count and its flags now meet it (+17.1 ps and
more); no end point of the dynamic header decoder is among the 2,000 worst end points the report
lists, and the paths that start at its registers (its code-length code lengths, to the decoder's end
record) have +336.9 ps. Whole command 1 h 10 min of wall time, 1.8 GB at the peak (``/usr/bin/time
-v``). The next cut is the symbol loop's second code off the late shift: the window head shifted by
each candidate's ``p + t`` formed per offset beside the table reads and one of them selected by
``e0.t`` (a one-hot select of precomputed shifts), and the loop's step into the decoder's state
taken from fewer levels; not built. The match lane row is still the run of 0ec856f: the lane with 2W
priming (the 16-offset bank arbitration, the 16:1 stored-byte select) has not been synthesized. The
encoder and queue manager rows are runs of commits 4c32649 and cd7adb6, after the changes named in
their sections.

Register unit (``AMP_UNIT=csr``, commit b64823f; both clocks):

===========================  ==================================================================
cells, boundary registers    1,291; 1,199
macros                       none
``core_clk`` worst slack     +1,102.0 ps on the output ports (flop to port); inside the unit
                             +1,407.7 ps (``core_rst_q`` to ``u_regfile/irq_enable_q``, 9
                             levels), data +1,454.2 ps (``u_regfile/cycle_hi_q`` increment,
                             7 levels)
``reg_clk`` worst slack      +2,878.0 ps (output port)
crossing exceptions          197 end points, worst +1,440.8 ps
                             (``u_cdc.dst_req_data_o`` to ``u_regfile/irq_enable_q``);
                             buffered +1,353.7 ps
failing end points           none in either view (buffered: the same clock slacks)
run                          44 s; the buffered view 9 s
===========================  ==================================================================

Read DMA (``AMP_UNIT=rdma``, commit b64823f; 14 requester ports, 64 outstanding):

===========================  ==================================================================
cells, boundary registers    378,426; 6,047
macros                       16 (131,072 bits: the reorder buffer)
``core_clk`` worst slack     raw +384.0 ps; buffered +204.0 ps (``u_idfree/shared_use_q`` to
                             itself, 43 levels with the buffers)
failing end points           none in either view
worst paths                  ``u_idfree/shared_use_q`` to itself (shared credit count, 32
                             levels), +384.0 ps; ``g_port[1].u_retctl/cancel_seq_o`` to
                             ``g_port[12].u_split.cur_beat_q`` (31 levels), +390.6 ps;
                             ``u_idfree/shared_use_q`` to ``g_port[0].u_split.cur_beat_q``
                             (33 levels), +464.5 ps; ``u_idfree/shared_use_q`` to
                             ``u_idfree/in_use_q`` (29 levels), +724.3 ps
run                          18 min 50 s, 1.8 GB; the buffered view 5 min 30 s
===========================  ==================================================================

Where the read DMA's cells are: the folders of the unit run above are gone, and the unit was
not synthesized again. Counted instead with Yosys alone on the same top and front end
(``read_slang --keep-hierarchy``, ``synth -noabc``: generic gates before technology mapping,
the reorder buffer as flops, not the flow's macros), commit 44a9c2f: 229,987 gates without the
reorder buffer's array, of which the 14 ports' output FIFOs and merge stages 91,518 (40 %: eight
words of 266 bits in flops per port, the merge of the residue and the FIFO write), the gather
walkers with their command FIFOs 70,644 (31 %), the return controls with their burst queues
35,412 (15 %) and the splitters 14,098 (6 %); the shared parts (ID free list and credits 5,462,
reorder-buffer control 2,663, rotator 1,839, AR issue 1,378) are small. Every port had the
gather walk, though the descriptor fetch, the two context restores and the compaction read-back
never send a gather command: with ``PORT_GATHER`` (read DMA page, *Parameters*) those four ports
are built without it, 16,524 gates (7.2 %) fewer in the same count (a walker without gather 501
gates against 4,632); ``amp_top`` and ``syn/amp_syn_rdma.sv`` pass the port map's
``PORT_GATHER`` (gather walk on the feeders, inflate lanes and encoders only); the unit run of
5baec54 (*Unit runs*) has it. The output FIFOs hold a port's share of returned data, so
that a stalled requester holds only its own; moving them into one shared RAM would need a head
register and a read arbiter per port and was not attempted.

Match lane (``AMP_UNIT=mlane``, commit 0ec856f, the same lane RTL as b64823f; one lane):

===========================  ==================================================================
cells, boundary registers    327,049; 791
macros                       324 (2,801,664 bits: hash table 288 x 256x34, history 36)
``core_clk`` worst slack     raw +728.4 ps; buffered +734.0 ps (``u_sel/m_cap_q`` to the history
                             RAM's read enable, 30 levels)
failing end points           none in either view
worst paths                  ``u_sel/m_cap_q`` (open match) to the history RAM's read address
                             (22 levels, 312 ps of it in the one gate that drives the address
                             of a bank's nine macros), +728.4 ps; byte count of the input beat
                             to ``u_asm/rec_o`` (8 levels), +852.2 ps; ``u_sel/u_in_skid``
                             valid to the hash table macros' enables (19 levels), +901.5 ps;
                             debug read address to the hash table macros' address (18 levels),
                             +931.2 ps
run                          15 min 29 s, 1.1 GB; the buffered view 3 min 40 s
===========================  ==================================================================

Token buffer (``AMP_UNIT=tokbuf``, commit b64823f, the eight 24-bit token banks before the
packed rows and the taper zones; one lane; not run since):

===========================  ==================================================================
cells, boundary registers    135,660; 965
macros                       256 (2,097,152 bits: the eight token banks)
``core_clk`` worst slack     raw +470.1 ps; buffered +941.2 ps (the debug read index to the
                             histogram read data, 28 levels)
failing end points           none in either view
worst paths                  ``u_pp/wp_q`` (write position) to the token banks' write data
                             (9 levels; all 2,000 worst end points are of this group),
                             +470.1 ps
run                          9 min 33 s, 0.9 GB; the buffered view 2 min 2 s
===========================  ==================================================================

Encoder (``AMP_UNIT=enc``, commit 4c32649, with the merged-beat skid buffer between packer and
accumulator; one lane):

===========================  ==================================================================
cells, boundary registers    101,157; 1,766
macros                       41 (335,872 bits: eight literal/length code-table copies, the
                             header RAM)
``core_clk`` worst slack     raw +436.2 ps; buffered +523.8 ps (``u_mrg_skid/skid_valid_q`` to
                             ``u_tbl/g_copy[0].u_d/rdata_o``, 39 levels with the buffers)
failing end points           none in either view
worst paths                  ``u_mrg_skid/skid_valid_q`` (the merged-beat skid buffer's ready) to
                             the distance code tables' read data ``u_tbl/g_copy[0].u_d/rdata_o``
                             (27 levels), +436.2 ps; the same start to the literal/length
                             macros' read address (18 levels) +700.8 ps and read enable
                             (22 levels) +728.3 ps; the table loader's ``u_tbl/t1_sym_q`` to
                             the distance tables' flops (11 levels) +780.7 ps; buffered, the
                             accumulator's ``u_acc/flush_q`` to ``u_acc/acc_q`` (35 levels)
                             +721.0 ps and to the skid buffer's registers +743.5 ps
run                          35 min 6 s, 0.8 GB (the flow's synthesis 25 min 22 s), on a
                             machine with a load average of about 40
===========================  ==================================================================

The stall of the packer's stages starts from the skid buffer's ready register; the accumulator's
take, which failed before (commit b64823f: raw -218.5 ps, buffered -148.1 ps, 19 end points at
the distance tables' read data, from ``u_acc/flush_q`` through every packer stage's enable, 43
levels; 97,516 cells), now ends at the skid buffer.

Queue manager (``AMP_UNIT=qm``, commit cd7adb6, with the registered fetch start condition, the
fetch credit read in stage B and the one-hot stage registers; 64 queues):

===========================  ==================================================================
cells, boundary registers    142,071; 4,200
macros                       10 (81,920 bits: descriptor cache 8, MSI table 2)
``core_clk`` worst slack     raw +248.5 ps; buffered +81.0 ps (``u_cmpl`` to ``u_regs/head_q``,
                             48 levels with the buffers)
failing end points           none in either view
worst paths                  completion ``u_cmpl`` (a register that Yosys left unnamed) to the
                             head pointers ``u_regs/head_q`` (38 levels), +248.5 ps, and to the
                             cache's per-queue counts ``u_dcache/cnt_q`` +309.3 ps; an abort
                             flag ``u_regs/abort_q`` to the dispatch arbiter's ``u_qos/credit_q``
                             (33 levels) +432.8 ps; the register access address
                             ``u_regs/rq_addr_q`` to the fetch arbiter's ``credit_q`` (29
                             levels) +522.0 ps, its ``mask_q`` +558.7 ps and ``u_fetch/start_ok_q``
                             +560.8 ps; buffered, ``u_dcache/queue_q`` to ``u_qos/credit_q``
                             +307.9 ps, ``rq_addr_q`` to the fetch arbiter's ``credit_q``
                             +367.5 ps and ``mask_q`` +443.2 ps; the dispatch arbiter's
                             ``mask_q`` is not among the 2,000 worst end points of either view
                             (above +567.1 ps raw, +459.6 ps buffered)
run                          36 min 33 s, 1.0 GB (the flow's synthesis 21 min 42 s), on a
                             machine with a load average of about 40
===========================  ==================================================================

Before these changes (commit b64823f: raw -53.8 ps with 5 failing end points, buffered -223.7 ps
with 21; 140,431 cells) the worst paths ran from ``u_regs/size_q`` through the fetch
eligibility and the 64-queue weighted round robin to ``u_fetch/fb_cred_q`` (44 levels); with
the fetch eligibility registered (queue manager page, "Fetch arbitration"), in a build folder of
its own, raw +63.5 ps and buffered -175.3 ps with 13 failing end points (from the descriptor
cache's credit count through the fetch start condition and the arbiter to ``u_fetch/fb_cred_q``,
-175.3 ps, 58 levels; the arbiter's ``mask_q`` -45.3 ps; the dispatch arbiter ``u_qos`` from
``u_dispatch/p3_q_q`` to its ``mask_q`` -34.5 ps, +173.6 ps raw). The start condition is now a
register, the grant's credit is read in stage B (``fb_cred_q`` is gone) and the stage queues are
one-hot registers, so none of these paths is among the worst.

Write DMA (``AMP_UNIT=wdma``, commit b64823f; 12 writer ports, 32 outstanding):

===========================  ==================================================================
cells, boundary registers    148,271; 5,075
macros                       60 (491,520 bits: the twelve port buffers of 16 x 288, five
                             register-file macros each)
``core_clk`` worst slack     raw +925.4 ps; buffered +796.4 ps (the same registers, 25 levels)
failing end points           none in either view
worst paths                  ``g_port[5].u_pack/rem_q`` (remaining capacity) to
                             ``g_port[5].u_sts.pend_q`` (19 levels), +925.4 ps; a port's
                             descriptor FIFO level to the ID table ``u_ids/tbl_slot_q``
                             (21 levels), +1,048.4 ps
run                          4 min 16 s, 0.9 GB; the buffered view 1 min 21 s
===========================  ==================================================================

Segment unit (``AMP_UNIT=seg``, commit 9e669f3, the conveyor and the holding buffer in eight
address groups; four lanes' feeders, checksum and placement):

===========================  ==================================================================
cells, boundary registers    244,807; 11,770
macros                       640 (5,242,880 bits: the four holding buffers, 160 each in eight
                             groups of 20)
``core_clk`` worst slack     raw +656.1 ps; buffered +426.6 ps
failing end points           none in either view
worst paths (raw)            the scheduler's ``u_sched/slot_rderr_q`` (a slot's read error) to a
                             feeder's ``sdone_q`` and beat FIFO (33 levels), +656.1 ps; the
                             split's ``seg_idx_o`` / ``seg_cnt_o`` to its two-half multiply
                             registers ``mul_hi_q`` / ``mul_lo_q`` (26 to 28 levels), +657.4 ps;
                             a placement channel's ``slot_o`` to the read enables of its holding
                             buffer group's macros (24 levels), +749.7 ps
worst paths (buffered)       ``u_sched/u_split/seg_cnt_o`` to ``mul_hi_q`` (37 levels),
                             +426.6 ps, and to ``mul_lo_q`` +463.6 ps; ``slot_rderr_q`` to the
                             feeders' beat FIFOs (43 levels), +609.4 ps; the placement's
                             ``state_q`` to ``next_off_q`` +619.3 ps; the Adler-32 combine
                             +623.9 ps
run                          the flow's synthesis 21 min (Yosys 19 min 14 s, 0.6 GB); timing,
                             raw 4 min, buffered 8 min; 1.6 GB at the peak of the whole run
                             (started 2026-12-19 21:15, on a copy of the tree, with tests of
                             other work beside it)
===========================  ==================================================================

Before the conveyor and the grouped holding buffer (commit b64823f: 181,187 cells, 11,510 in the
boundary registers, 640 macros), the raw view failed at -3,290.2 ps on 4,524 end points: 4,480
from a holding buffer's read pointer ``u_hold.rd_ptr_q`` to the read address pins of its 160
macros (1 level: the unbuffered net of 160 macro loads) and 44 from its write pointer to itself;
the buffered view passed at +622.7 ps. With an address register per group of 20 macros no
holding-buffer path is among the failing or the 2,000 worst raw end points but the read enables
(+749.7 ps). After placement a group's address net spans its 20 macros' area; that wire delay
remains to be measured in a layout. The unit has 63,620 cells more than at b64823f; the
difference is not broken down by module here.

Debug and performance unit (``AMP_UNIT=dbg``, commit b64823f; 48 counters, 512-entry trace):

===========================  ==================================================================
cells, boundary registers    263,765; 5,041
macros                       4 (32,768 bits: the event trace)
``core_clk`` worst slack     raw +585.2 ps; buffered +328.1 ps (the same registers, 41 levels with
                             the buffers)
failing end points           none in either view
worst paths                  ``u_tevt/slot_valid_o`` (event trace slot) to the trace's input
                             queue ``u_trace/q_mem_q`` (26 levels), +585.2 ps; the register
                             window's request to ``u_trace`` pointers (21 levels), +979.1 ps
run                          17 min 27 s, 1.3 GB; the buffered view 2 min 31 s
===========================  ==================================================================

Where the debug unit's cells are, counted the same way (Yosys ``synth -noabc`` of
``amp_syn_dbg``, generic gates; the event trace ring, 4 macros in the flow, left out), commit
44a9c2f: 156,293 gates, of which the performance counters 135,393 (87 %). Each of the 48
counters selects its amount from the 256 x 8-bit event bus with its own 256-to-1 multiplexer of
8 bits, about 98,000 two-input multiplexers in all, while only 114 of the 256 entries can be
non-zero and only 36 of them in more than bit 0. The unit builds the bus register and the
selects for those bits only (``EVT_USED``, debug unit page, "Event bus"): the counters then take
61,377 gates, the event bus 1,030 (2,474 before), the unit 80,833 (48 % fewer). The rest of the
counters are the 48 counters and their 48 shadows (134 flops each, with the clear, load and
snapshot selects), which the snapshot of all counters in one cycle keeps in flops. Not yet
measured by a unit run of the flow.

Whole design
~~~~~~~~~~~~

A whole-design ``make synth`` of commit 0ec856f (the RTL of b64823f; on a copy of the tree),
started 2026-12-19 12:44, was ended by signal 9 after 52 min of Yosys, at a peak of 12.9 GB,
in the optimisation after technology mapping (before ABC), while other builds shared the
machine's 23 GB; no netlist and no figures. No whole-design run of the present tree has
finished, so the per-unit reset registers of ``amp_top`` and the paths between units are not
yet timed.

Earlier runs, on older trees:

- The first whole run (the match lane still with 322-bit buckets, the inflate lane with 17
  distance first-level copies, before the per-unit reset registers) finished: 2,408,287 cells,
  3,100 macros, 26,050,560 macro bits; Yosys 2 h 10 min of wall time (36 min of CPU), 5.2 GB,
  the timing run 10.0 GB. ``core_clk`` worst slack -2,503.1 ps with 67,493 failing end points:
  the data paths all in the inflate lanes (the table fill's write-select broadcast to the 17
  distance copies), the rest paths from the unbuffered core reset; ``reg_clk`` +2,761.3 ps;
  crossing exceptions +1,518.2 ps. The inflate lane's copies and the reset tree have been
  changed since.
- A whole run of commit 3c8af28 failed the flow's memory check on the table builder's sorter
  array, which the RTL now declares packed; a later one, with the limit raised on a copy, was
  ended by the out-of-memory killer after 54 min of Yosys at 11.0 GB.
- Inflate lane alone (``AMP_UNIT=ilane``, commit acf2dcd): 167,674 cells, 267 macros,
  ``core_clk`` worst slack -877.7 ps with 2,774 failing end points, all starting at the bit
  buffer ``u_bitrd/bb_o`` (the symbol loop with two chained lookups and the consume shift in one
  cycle); the fix belongs to the inflate lane.
- Table builder alone (``AMP_UNIT=htb``, commit 3af53c9 with the sorter array packed on the
  copy): stopped in ABC's mapping of the sorter 47 min after its start, to free memory for a
  whole run; no figures.

Not run for the server configuration: placement and routing, the fast corner, hold (the
bring-up configuration's layout is under "Layout").

Layout (``make pnr``)
---------------------

``make pnr`` lays out the bring-up configuration, the smallest shipped one, with the stock
OpenROAD flow on ASAP7: synthesis, floorplan, placement, clock tree, global and detailed
routing and the flow's final report, then a sign-off timing run and a check of the reports. It
is not part of ``make ci``. The configuration is past 40,000 cells, so it is laid out unit by
unit, a repeated unit once, through the flat-port unit tops of *Flow* (``syn/amp_syn_<unit>.sv``,
with their boundary registers) from the one ``syn/config.mk`` and ``syn/amp_top.sdc``.

- Bring-up selection: ``AMP_CONFIG=bringup`` in ``syn/config.mk`` defines ``AMP_BRINGUP``, which
  sets each unit top's parameter ``BRINGUP`` and with it the defaults of its other parameters to
  the package's ``BU_*`` values (those ``rtl/top/amp_bringup.f`` gives ``amp_top``); for
  ``amp_top`` itself the flow gets the parameters of ``rtl/top/amp_bringup.f``
  (``VERILOG_TOP_PARAMS``). The design's nickname gets ``_bu``.
- Settings (``syn/config.mk``): both corners, ``CORNERS = WC BC`` (the slow and fast NLDM
  libraries with the macros' Liberty), the RAM macros of *Flow* with ``MACRO_PLACE_HALO = 2 2``,
  ``CORE_UTILIZATION = 40``; everything else is the flow's default for the platform, including
  its timing repair after placement, clock tree and global routing and its antenna repair.
- Constraints: ``syn/amp_top.sdc`` unchanged, as in *Constraints*: ``core_clk`` 2,000 ps
  (500 MHz), ``reg_clk`` 5,000 ps (200 MHz) in the register unit, minimum and maximum delays,
  driving cell and load on every port.
- ``syn/pnr_run.sh [build folder] [unit ...]`` (``make pnr``, ``PNR_UNITS`` to select units,
  default every unit, smallest first) runs each unit in ``<build folder>/orfs_<unit>``:
  the flow's ``synth``, ``route`` and ``do-finish`` targets, then ``syn/pnr_sta.tcl`` and
  ``syn/pnr_report.py``. It goes on to the next unit after a failure and fails at the end if
  any unit failed.
- ``syn/pnr_sta.tcl`` loads the final database with the parasitics the flow extracted after
  routing (``6_final.spef``, read for each corner; a missing file stops it with an error),
  propagates the clocks and writes, per corner, the worst setup and hold slack over every path
  group (register and macro pins, output ports, recovery and removal, the crossing
  exceptions) with the number of failing end points; the cells (without fill, tap and decap
  cells) and macros; the design area and utilisation (``report_design_area``); the unrouted
  nets (a signal net of two or more pins with no routed wire); and the ports without a delay
  (a port whose worst path, unconstrained paths included, is unconstrained; ports on no path,
  such as inputs that drive nothing after synthesis, are counted apart).
- ``syn/pnr_report.py`` fails on an unrouted net, a router DRC violation (the detailed
  router's final report ``5_route_drc.rpt`` and its metric ``detailedroute__route__drc_errors``
  must both say zero), a negative setup or hold slack or a failing end point at either corner,
  a corner of ``WC BC`` without figures or without a timing path, a port without a delay, and
  a report that is missing, incomplete (no end line) or has a line it cannot read. On copies
  of the register unit's reports (below) with one bad value each it failed each time: an
  unrouted net, a violation in the DRC report, a violation count in the router's metrics, a
  negative slow-corner setup slack, a negative fast-corner hold slack, a failing end point
  with positive worst slack, the fast corner missing, no hold path, a port without a delay, a
  slack it cannot read, the timing lines cut before their end, and each of the three reports
  missing; on the unchanged copy it passed.

Layout figures
~~~~~~~~~~~~~~

Each unit run on a copy of the tree at the commit named, one layout at a time on a machine
shared with other builds and simulations (load average about 20 on 8 cores), ``NUM_CORES=2``,
2026-12-19. Slack is that of ``syn/pnr_sta.tcl`` on the routed database with extracted
parasitics; cells exclude fill, tap and decap cells; area and utilisation are
``report_design_area``'s (standard-cell area over the core area). Wall time is that of the
flow's steps from synthesis to the final report. The runs below were made under the earlier
port constraints (one delay of 40 % of the period, minimum and maximum alike, on every port,
so that no hold check at a port could fail; no driving cell, input slew or load).

==========  =====  ======  ========  =====  ================  =================  ===  ======
unit        cells  macros  area      util.  WC setup / hold   BC setup / hold    DRC  wall
                           (um^2)           (ps)              (ps)                    time
==========  =====  ======  ========  =====  ================  =================  ===  ======
``csr``     2,736  0       501       44 %   +904.9 / +64.9    +1,054.2 / +30.7   0    47 min
==========  =====  ======  ========  =====  ================  =================  ===  ======

- Register unit (``PNR_UNITS=csr``; the RTL, unit top, flow settings and SDC of commit 14f77a2;
  the flow's targets of ``syn/pnr_run.sh`` run one after the other by hand, then that commit's
  ``syn/pnr_sta.tcl`` and the ``syn/pnr_report.py`` of 2075290 on the result: PASS):
  no failing end point at either corner, 0 unrouted nets, 0 ports without a delay (66 on no
  path: the queue error inputs above the bring-up configuration's four queues and other
  inputs that drive nothing), core area 1,141 um^2. The worst setup paths at both corners are
  the boundary registers to the output ports (40 % output delay); the worst hold paths the
  interrupt register into its boundary register. The detailed router needed four iterations
  (841, 66, 23, 0 violations) and 33 min 24 s of the 47 min; global routing 6 min; peak memory
  of the run 2.0 GB.
- The same unit again through the target itself, ``make pnr PNR_UNITS=csr`` on a copy of
  commit d91232f: exit status 0, ``pnr_report.py`` PASS with the same figures (cells, area,
  the four slacks, 0 DRC, 0 unrouted nets, 0 ports without a delay); 39 min 38 s in all
  (``syn/pnr_run.sh``'s own count 2,378 s; detailed routing 26 min 6 s), peak memory 1.9 GB.

Under the present constraints (*Constraints*) the register unit has no layout:
``NUM_CORES=2 make pnr PNR_UNITS=csr`` on a copy of commit 2777ad3 (2026-12-21, under
``/usr/bin/time -v``) failed after 4 min 43 s (0.44 GB), in the flow's clock tree step. After
the clock tree, the flow's timing repair found 152 end points with hold violations, worst
-147.5 ps and total -21,307.4 ps over the two corners: the boundary registers of the input
ports (``qm_csr_in_q``, ``dbg_csr_in_q``, ``wdata_q``, ``awaddr_q``, ``araddr_q``,
``qerr_q``, ``irq_evt_q``, ``core_rst_q`` and the others), whose clocks arrive through the
clock tree while each input's minimum arrival is 0 at the ideal edge of the port's clock. The
repair inserted 616 hold buffers (+8.9 % area), left -88.8 ps worst and -6,273.9 ps total,
and stopped at its buffer limit ("Max buffer count reached", RSZ-0060), which ends the flow.
No setup violation was found there. The hold requirement at an input is the clock tree's
insertion delay to its boundary register plus the register's hold time, as the launching flop
on the other side is taken at the ideal edge with no delay after it; RTL does not change it.
The same target with the flow's timing repair after the clock tree and global routing turned
off (``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1 NUM_CORES=2 make pnr PNR_UNITS=csr``,
the two settings on the command line only, on a copy of 2777ad3, to measure the routed block;
three earlier starts were stopped by the memory guard) ran to the end: 21 min 35 s, 1.90 GB;
``pnr_report.py`` FAIL on hold. 2,761 cells, no macros, 506.0 um^2 at 44.0 %; slow corner
setup +906.6 ps, hold -136.6 ps on 152 end points; fast corner setup +1,054.4 ps, hold -72.7 ps
on 152 end points; 0 DRC violations, 0 unrouted nets, 0 ports without a delay (66 on no path).
The 152 failing end points are the input ports' boundary registers, worst ``dbg_csr_in_i[8]``
to ``dbg_csr_in_q[8]``; no register-to-register or output path fails. The flow's metrics on
the way: hold -147.5 ps and -21,307.4 ps total after the clock tree (skew 17.8 ps for setup,
29.0 ps for hold), -150.1 ps after global routing.

- Queue manager (``PNR_UNITS=qm``, ``syn/pnr_run.sh`` of commit 14f77a2 on a copy): stopped by
  hand in detailed placement, 37 min after its start, to leave the machine to the register
  unit's ``make pnr`` run in the time left; no routing, no sign-off figures. What it had
  measured: 61,866 cells after synthesis (the bring-up queue manager with its boundary
  registers) with 8 register-file macros (the descriptor cache), placed with their 2 um halos
  by the flow's macro placer; core area 29,219 um^2 at 40 % utilisation; after global
  placement and the resizer's repair the flow's own report gave a worst setup slack of
  +146.9 ps with placement-estimated parasitics; synthesis 6 min 37 s, floorplan 7 min 22 s,
  global placement 13 min 29 s, resizing 6 min 6 s; peak memory 1.3 GB.
- Every other unit: not started. At the speed measured on the register unit (47 min for 2,736
  cells on the shared machine, 33 min of it detailed routing) and with the tool notes' figure
  of about an hour for 30,000 routed cells on ASAP7 (60,000 cells take 18 GB), the units of
  the bring-up configuration, the queue manager at 61,866 cells and the others larger by their
  server runs (101,000 to 378,000 cells there; no bring-up synthesis of them has been run),
  need hours each, one at a time.

Netlist tests
-------------

Not built. The requirement: the whole bring-up configuration synthesized (ASAP7 cells, with
simulation models of the RAM macros) passes one top-level test (a compress and an inflate job
through the queues) and, started from X in Icarus, leaves reset with every control output
known. What exists: the RAM macro simulation models in ``dv/netlist`` (one module per macro
of *Flow*, named after it, with the pins of the macro's Liberty and LEF, on two shared models
``amp_nl_sram_1p`` and ``amp_nl_rf_1r1w``: one-cycle read, read data held between reads, no
write mask on the SRAMs, a bit mask on the register file, contents unknown at start), and
``dv/netlist/run_ram_check.sh [build folder]``, which checks them against the behavioural RAM
wrappers: it builds ``amp_nl_ram_tb`` with Verilator with ``AMP_ASAP7_MACROS`` (the wrappers
tile the models: nine ``amp_ram_1p`` sizes covering each SRAM macro type and tilings of several
rows and columns, three ``amp_ram_1r1w`` sizes of one to sixteen register files) and without
it (the wrappers' own arrays), drives both with the same stimulus (every address written,
then 20,000 cycles of random reads, writes, reads of the address being written and debug
reads) and compares the read data of every cycle after each instance's first read. At commit
d91232f it passed (239,991 values agree); on copies with one fault planted in a model (the
SRAM reading on a write, the register file's write mask inverted) it failed. It is not part
of ``make ci`` (it is run by hand; no make target). Missing: a synthesis of the whole
bring-up configuration (``AMP_CONFIG=bringup`` with ``syn/config.mk``; none was run), the
top-level test on its netlist, the Icarus reset test, and the make target.
