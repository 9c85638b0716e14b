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
  target. ``AMP_UNIT=<unit> syn/run_synth.sh`` synthesizes one unit alone through its
  flat-port top ``syn/amp_syn_<unit>.sv`` (same config and SDC): ``mlane`` (one match lane),
  ``htb`` (the table builder), ``ilane`` (one inflate lane with its copy engine). These tops
  register every port once, the reset included, so that a unit's paths are timed from and to
  flops as at the top level, not against the 40 % I/O budget; they are for timing only and are
  never simulated.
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
  groups with ``-allow_paths``: the crossings stay timed, so the exceptions below apply, and a
  crossing they do not name is timed against the clock edges and shows as a failure. Hold is
  not checked between the two clocks.
- Synchronizer first stages (``sync_q[0]`` of ``amp_cdc_sync``, in ``amp_cdc_handshake`` and
  ``amp_csr_rst_hs``): maximum delay of one destination period, data path only.
- Bundled data of ``amp_cdc_handshake`` (request data register to ``core_clk``, response data
  register to ``reg_clk``): maximum delay of one destination period, data path only. The
  receiving side uses the data no earlier than three of its clock edges after it captures the
  toggle, and the toggle path is bounded the same way, so the data are settled before use.
- Input and output delays of 40 % of the period on every port of each domain.

Storage per lane
----------------

From the RTL parameters of the current tree (server configuration); "macro" means the array is
over 4,096 bits and synthesis builds it from fake macros, "flops" that it stays a flop array.
The holding buffer and the inflate tables in this form were not yet in the tree of the first
run below; the synthesized figures per unit are in *Figures*.

==============================  ==========================================  ==============
array (per lane)                organisation                                bits
==============================  ==========================================  ==============
match-lane hash table           32 x 256 x 275 (two copies of 16 banks),    2,252,800
                                macros; 12,288 flops (newest, live, epoch)
match-lane history              4 x 1,032 x 64, macros                      264,192
token buffer                    8 x 4,096 x 24 (two halves of 16K tokens),  786,432
                                macros
holding buffer (placement)      4,096 x 263 (32 data bytes, count, last)    1,077,248
inflate history (per ilane)     16 x 2,048 x 8, macros                      262,144
inflate tables (per ilane)      first level: literal/length 2 x 512 x 26,   40,576
                                distance 64 x 26; second level 288 x 26
                                and 32 x 26 (RAM wrappers, 36,608); loop
                                tables 512 x 7 and 64 x 6 (flops, 3,968)
==============================  ==========================================  ==============

The match lane's page gives the hash table's layout and why each field has its width. The
holding buffer is four windows of output (``4 * CWIN_BYTES / 32`` beats); it is the largest
array of a lane after the hash table. The 17 distance first-level copies of the first run's
inflate lane (28,288 flops per lane) are gone: the lane now reads its
first-level tables from two literal/length copies and one distance copy, and its symbol loop
from two small flop tables (the inflate lane's page, lookup tables). The
register-file macro is 64 bits wide, so the inflate history's 8-bit banks fill an eighth of
their macros (16 x 16 macros of 128 x 64 for 262,144 bits): wider banks would use an eighth of
the macro area.

Figures
-------

First run: the tree as it stood at the start of this work, with the RAM mapping above, whole
design in one run (``make synth``'s flow on a copy of the tree; the match lane still had its
322-bit buckets). Yosys took 2 h 10 min of wall time (the machine was shared; 36 min of CPU)
and 5.2 GB at its peak, the conversion to the flow's database 6.7 GB; ABC took 67 min of it,
one kept module after another, with every lane's copy synthesized separately.

Cells per unit instance (macros count as cells; RAM bits are macro capacity, which exceeds
the array bits where a macro is only partly used):

=========  =========  =========  ======  ==========
unit       instances  cells      macros  RAM bits
=========  =========  =========  ======  ==========
csr        1          1,244      0       0
enc        4          32,005     0       0
ilane      2          235,165    288     2,359,296
mlane      4          279,924    356     3,080,192
qm         1          114,392    10      81,920
rdma       1          300,039    16      131,072
seg        1          46,511     0       0
tokbuf     4          25,485     256     2,097,152
wdma       1          124,921    50      409,600
top        1          1,189      0       0
total                 2,408,287  3,100   26,050,560
=========  =========  =========  ======  ==========

Only the cells of modules over 1,000 gate equivalents are kept per module; smaller modules are
flattened into their parent, and the glue of a unit whose own module is small (the match
lane's top, the queue manager's top, the register block) is counted in the parent (``top``).

Timing of the first run (``core_clk`` 2,000 ps, ``reg_clk`` 5,000 ps, slow corner, setup, data
pins only; 9 min 33 s and 10.0 GB for the timing run):

- ``core_clk``: worst slack -2,503.1 ps, 67,493 failing end points. ``reg_clk``: worst slack
  +2,761.3 ps, none failing. Crossing exceptions: 196 end points, worst slack +1,518.2 ps.
- Failing end points by unit instance, paths that start at the core reset synchronizer
  counted apart (the synchronized reset is one net to every flop of the domain, not buffered
  before placement):

  =========================  ============  ===========  ===========  ========================
  unit instance              data paths    worst slack  from reset   worst slack from reset
  =========================  ============  ===========  ===========  ========================
  ``g_ilane[0|1].u_ilane``   28,448 each   -2,503.1 ps  598 each     -946.2 ps
  ``u_rdma``                 0                          1,768        -972.4 ps
  ``u_seg``                  0                          528          -727.5 ps
  ``u_csr``                  0                          268          -722.3 ps
  ``u_qm``                   0                          4,793        -714.4 ps
  ``u_wdma``                 0                          1,176        -635.2 ps
  ``g_clane[*].u_tokbuf``    0                          82 each      -526.0 ps
  ``g_clane[*].u_mlane``     0                          103 each     -525.6 ps
  ``g_clane[*].u_enc``       0                          32 each      -448.2 ps
  =========================  ============  ===========  ===========  ========================

- The failing data paths are all in the inflate lanes: start ``u_fill/sym_q[8]`` (the table
  fill's symbol register), through the fill's write-select decode (eight gates, then nets of
  52, 50 and 117 loads without buffers, 3.7 ns) into the write enables and data of the 17
  distance first-level copies in ``u_lut`` (``g_dcand[*].u_d1``, flop arrays of 64 x 26), end
  at their ``mem_q`` flops. Fix (inflate lane, not made here): register the fill's write
  address, data and enable once more, with one register copy per group of RAM copies, so that
  the broadcast to the 17 copies starts at flops and has a cycle of its own; or keep the 17
  copies in one 64 x 442 RAM (a macro) written in one access.
- The paths from the reset synchronizer are the reset net without a buffer tree; they end at
  the synchronous-reset gates of every unit. Fix (top level, not made here): one reset
  register per unit (or per lane), loaded from the synchronized reset, so that the domain's
  reset net has a few loads and each unit's own reset net is registered; placement then
  buffers each local net.
- In the match lane and in the common cells no data path fails; no timing fix was needed in
  ``rtl/mlane`` or ``rtl/common``.

Second run: the match lane alone (``AMP_UNIT=mlane``, ``syn/amp_syn_mlane.sv``) after its
hash-table change, same config and SDC, one lane for the four identical ones. 16 min wall
time, 1.4 GB peak.

- 300,748 cells (first run: 279,924 per lane), 324 macros, 2,801,664 macro bits (first run:
  356 and 3,080,192): the hash table is 288 macros of 256 x 34 (2,506,752 bits for 2,252,800
  array bits; first run 320 macros, 2,785,280), the history 36 register-file macros
  (294,912 bits for 264,192). The cells grow by the 8,192 live and epoch flops per lane and
  their update and read logic.
- ``core_clk`` worst slack +152.1 ps, no failing end point; the worst paths run from the byte
  count input (with its 800 ps input delay) into the assembler's record register.

Third run: the whole design at commit 3c8af28 (``make synth``'s flow on a copy of the tree),
2026-12-19. It failed in Yosys after 21 min, before any netlist: the flow's memory check found
one array over ``SYNTH_MEMORY_MAX_BITS``, the table builder's sorter cell array
(``amp_htb_pq`` in ``u_htb.u_front``, ``cell_t cell_q[N]``, 316 cells), which Yosys infers as
an 8 x 2,304 memory (18,432 bits) although every cell is read and written each cycle; no other
array was over 4,096 bits. Declared packed (``cell_t [N-1:0] cell_q``) the array is no memory
(checked with Yosys on ``amp_htb_pq`` alone, server parameters); the array is now declared
packed in the RTL (no whole run has been made since). A later whole run on a copy with the limit raised to 20,000 bits (not a setting of
this project) was ended by the machine's out-of-memory killer after 54 min of Yosys at
11.0 GB, while other builds shared the machine. No whole-design figures exist for this tree.

Unit runs, 2026-12-19, on copies of the tree, one unit through its registered flat-port top
(``AMP_UNIT=<unit> syn/run_synth.sh``, the steps of ``make synth``), same config and SDC;
Yosys took about 11 min of wall time and under 1 GB per lane, the timing step under 1 min:

- Table builder (``AMP_UNIT=htb``, commit 3af53c9): fails the same memory check in 4 min. With
  the sorter array declared packed in the copy only, the run was still in technology mapping
  (ABC) of the sorter 47 min after its start when it was stopped to free memory for the whole
  run; no figures.
- Inflate lane (``AMP_UNIT=ilane``, commit acf2dcd): 167,674 cells (2,305 more in the boundary
  registers), 267 macros, 2,187,264 macro bits. ``core_clk`` worst slack -877.7 ps, 2,774
  failing end points, all inside the lane and all starting at the bit buffer register
  ``u_bitrd/bb_o``: 271 end in the bit buffer itself (worst -877.7 ps), 633 in the decoder
  (``u_dec``: ``end_rec_o``, ``sav_o``, ``v1_*``; worst -430.3 ps), 1,870 in the table build
  (``u_build``: the code-length RAM ``u_lens`` flop array, ``valid_q``, ``ll_cnt_q``,
  ``d_cnt_q``; worst -267.3 ps). The worst path has 66 cells in 2,859 ps: bit buffer, first
  table lookup in ``u_lut`` (to 646 ps), decoder (to 1,040 ps), second lookup in ``u_lut`` (to
  1,522 ps), decoder length and advance (to 2,184 ps), bit-buffer shift (to 2,859 ps): the
  symbol loop with two chained lookups and the consume shift in one cycle. The build paths run
  from the bit buffer through 31 cells of the decoder (to 1,404 ps) into the build's
  counters and length writes. Before placement, without wire loads; the fix belongs to the
  inflate lane.
- Match lane (``AMP_UNIT=mlane``, commit 3af53c9 plus the lane's debug read ports, the RTL
  of this commit): 327,049 cells (791 more in the boundary registers), 324 macros,
  2,801,664 macro bits (hash table 288 macros of 256 x 34, history 36 register-file macros, as
  in the second run). ``core_clk`` worst slack +728.4 ps, no failing end point; the worst
  paths run from the selector's open-match registers (``u_sel/m_cap_q``) into the history
  RAM's read address pins. The second run's worst path (+152.1 ps) started at an input port
  with its 800 ps input delay; with registered ports that budget no longer applies. No path
  of the lane fails, so no timing change was made in ``rtl/mlane``.

Not run: a whole design of this tree (so the per-unit reset registers and the other units'
timing are not yet measured), the table builder and the other units alone, placement and
routing, the fast corner, hold.
