Read DMA (``amp_rdma``)
=======================

The read DMA serves an array of requester ports (queue manager, compression lane feeders,
inflate lanes, context restore, compaction reads) on the AXI4 manager read channels. Each port
takes commands (byte address, byte length, job tag, optional gather list) and returns, in
command order, a byte stream realigned so that the first byte of a command sits in byte 0 of a
beat. The DMA splits commands into INCR bursts, allocates AXI IDs and keeps a reorder buffer keyed
by ID and beat. IDs (each with its eight reorder-buffer beats) come from a shared credit pool:
every port has a reserved minimum and a cap, the rest is shared, so that a port that stops
taking data holds at most its cap and never blocks another port's returns.

This page is the unit's specification: the external behaviour (sections *Parameters* to
*Timing*) binds the RTL and is what the unit testbench checks; the later sections describe the
microarchitecture.

Parameters
----------

=================  ===========================  ==================================================
parameter          default                      legal values (checked at elaboration)
=================  ===========================  ==================================================
``NUM_PORTS``      4                            1 .. 16
``DATA_BYTES``     32                           16 or 32 (AXI data width / 8)
``OUTSTANDING``    64                           ``NUM_PORTS`` .. 64 (AXI IDs, bursts in flight)
``PORT_MIN``       ``'{default:                 array of ``NUM_PORTS``; each entry >= 0, sum of
                   OUTSTANDING/NUM_PORTS}``     all entries <= ``OUTSTANDING``
``PORT_CAP``       ``'{default:                 array of ``NUM_PORTS``; entry ``p`` from
                   OUTSTANDING/NUM_PORTS}``     ``max(1, PORT_MIN[p])`` to
                                                ``PORT_MIN[p] + POOL``
``PORT_GATHER``    ``'{default: 1'b1}``         array of ``NUM_PORTS`` bits; 0 builds port ``p``
                                                without the gather walk (*Gather*)
=================  ===========================  ==================================================

A *credit* is one allocated burst: an AXI ID and its eight reorder-buffer beats. ``PORT_MIN[p]``
credits are reserved for port ``p``; the remaining ``POOL = OUTSTANDING - sum(PORT_MIN)`` are
shared. Port ``p`` may allocate a burst when it holds fewer than ``PORT_MIN[p]`` credits, or
when it holds fewer than ``PORT_CAP[p]``, a shared credit is free and ``pool_hold_i[p]`` is low.
A port's shared use is the number of its credits above its minimum (``max(0, in_use[p] -
PORT_MIN[p])``); the shared credits in use are the sum of these. So at most ``sum(PORT_MIN) +
POOL = OUTSTANDING`` credits are ever held, and a port that may allocate always finds a free ID.
With ``PORT_MIN = PORT_CAP`` (no pool) every port has a fixed share.

``PORT_MIN`` and ``PORT_CAP`` are declared ``parameter int unsigned PORT_MIN [NUM_PORTS]``.
When ``NUM_PORTS`` differs from its default, pass them as named array ``localparam``\ s:
Verilator 5.052 sizes an assignment-pattern literal in the instance's parameter list by the
default ``NUM_PORTS`` and rejects it. The server configuration uses ``DATA_BYTES = 32``,
``OUTSTANDING = 64``; bring-up uses ``DATA_BYTES = 16``, ``OUTSTANDING = 8``.

A port with ``PORT_MIN[p] = 0`` waits for a shared credit, so it can wait as long as other ports
hold the pool. The integrator's rule, with the top level's values below (*Read credits and
waits*): a port may have no reserved credit only when no port that holds credits waits on its
data; a port that another credit-holding port waits on has a reserved minimum of at least one,
or that other port holds no credit while it reads.

Read credits and waits
~~~~~~~~~~~~~~~~~~~~~~

A port *holds* credits from its bursts' AR handshakes until their beats have left the reorder
buffer into the port's output buffer, which its requester empties. A port *waits on* a unit
when its requester stops taking beats until that unit makes progress; then it holds its credits
(up to its cap) while it waits. A cycle of waits in which some port has no reserved credit and
its credits are held by another port of the cycle can never end. The write DMA never waits for a
read (it issues AW only with the whole burst buffered, write DMA page), so every chain of waits
that reaches the write DMA ends there. Ports in the order of the top level's port map
(``amp_top``, ``RD_*``); minimum / cap as built (server: 64 credits, minimums 49, pool 15;
bring-up: 8 credits, minimums 5, pool 3, eight ports):

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 34 34

   * - port
     - server min / cap
     - bring-up min / cap
     - waits on while it holds credits
     - why no cycle of waits exists
   * - descriptor fetch (queue manager)
     - 2 / 17
     - 0 / 3
     - nothing: a fetch never takes more descriptors than there are free cache entries, so its
       beats are always taken
     - it waits on no port; on bring-up it may wait for a shared credit, and the ports that hold
       them never wait for a descriptor fetch, so they release them
   * - compress feeders, one per lane
     - 7 / 22
     - 1 / 4
     - its lane's search, token buffer, the shared table builder (table credit), the encoder and
       its stored-block re-read, and the output placement, where a later segment waits for the
       sizes of its job's lower segments and for the compaction read-back
     - the lowest unfinished segment always progresses (segment unit page, lane control): its
       feeder, its encoder's re-read and the read-back have reserved credits, and a waiting
       lane's ``pool_hold_i`` returns its shared ones; nothing it waits on waits on an inflate
       port. The server minimum streams 8 B/cycle at 200-cycle memory; the bring-up cap of 4 is
       its 4 B/cycle at 100-cycle memory
   * - inflate lanes' source reads, one per lane
     - 4 / 19
     - 0 / 3
     - its decoder, command FIFO, copy engine and output stage, which end in the write DMA;
       never the context port: the lane holds no source credit while a restore or history load
       reads (inflate lane page, job control, read order)
     - the write DMA never waits for a read, and the restore and the history load end before the
       source read is issued (a zlib job with a dictionary first reads its two header bytes,
       which the lane takes at once, and waits until the port is idle). Without that order the
       source read of a job in its history load can take the whole bring-up pool of 3, is not
       taken while the load waits for a shared credit, and the job never ends
   * - encoders' stored-block re-reads, one per lane
     - 2 / 17
     - 1 / 4
     - the encoder's bit packer and the lane's placement channel, which waits for the lower
       segments of the job (as the feeders)
     - as the feeders; a reserved credit, since the lane's feeder, waiting behind its encoder,
       may hold the pool while the encoder needs these bytes
   * - inflate lanes' context restores and history loads, one per lane
     - 1 / 16
     - 0 / 3
     - the lane's command FIFO and copy engine, which hold no other work then (the decoder has
       not started), so the beats are taken at 16 B/cycle
     - the lane's source port holds no credit meanwhile (read order); every other holder of a
       shared credit never waits on an inflate lane, so a shared credit frees and the round-robin
       issue gives it to this port within ``NUM_PORTS`` grants
   * - compaction read-back
     - 1 / 16
     - 1 / 4
     - the write DMA only (its beats go into the lane's final stream)
     - a reserved credit, since a lane whose read-back is pending may hold the pool through its
       feeder
   * - next release: far-history read, one per inflate lane
     - 1 / 14 (pool 13)
     - not fixed yet: see below
     - before it issues: the write DMA's durable offset, holding no credit (a far read is issued
       only for durable bytes); while it holds credits: the lane's copy engine, which takes far
       bytes for its oldest command
     - the lane's source port waits on the copy engine, which waits on this port, so this port
       must never wait for a credit the source port holds: a reserved credit on server

On bring-up the far-history port has no room as a port of its own: a ninth port exceeds
``NUM_PORTS <= OUTSTANDING`` (8), and a reserved credit leaves a pool of 2, below the feeder
cap of 4 that the elaboration check requires. Two ways keep the rule there, for the port's
designer to choose: the far reads share the context read port (idle while the lane runs, by the
read order) with that port's minimum at one, which needs the feeders' cap check revisited; or
they share it with no reserved credit and the inflate source port's cap is its minimum plus the
pool minus one (2), so that one shared credit is never held by the source and frees in bounded
time as above, at the cost of the bring-up inflate source's rate (2 bursts in flight).

The feeders' ``pool_hold_i`` comes from the output placement: it is high while the lane's
segment waits on a nearly full holding buffer with no provisional room, so a waiting lane
drains back to its reserved minimum and leaves the pool to the other lanes. The inflate lane's
read order is checked by ``amp_ilane_rdord_chk`` (``dv/sva/ilane``).

Ports
-----

Grouped as in the RTL; all signals are synchronous to ``clk_i``.

=========================  ======  ===================  =========================================
signal                     dir     width                function
=========================  ======  ===================  =========================================
``clk_i``                  in      1                    core clock
``rst_ni``                 in      1                    synchronous reset, active low
``port[NUM_PORTS]``        --      ``amp_rd_if.dma``    requester ports (``DATA_BYTES`` wide)
``m_axi_arid``             out     6                    AR: ID, always ``< OUTSTANDING``
``m_axi_araddr``           out     48                   AR: address, a multiple of ``DATA_BYTES``
``m_axi_arlen``            out     8                    AR: beats - 1, 0 .. 7
``m_axi_arsize``           out     3                    AR: ``log2(DATA_BYTES)`` (full width)
``m_axi_arburst``          out     2                    AR: ``2'b01`` (INCR)
``m_axi_arlock``           out     1                    AR: 0
``m_axi_arcache``          out     4                    AR: ``4'b0011`` (normal, non-cacheable,
                                                        bufferable)
``m_axi_arprot``           out     3                    AR: ``3'b000``
``m_axi_arqos``            out     4                    AR: 0
``m_axi_arvalid``          out     1                    AR: valid
``m_axi_arready``          in      1                    AR: ready
``m_axi_rid``              in      6                    R: ID
``m_axi_rdata``            in      ``DATA_BYTES*8``     R: data
``m_axi_rresp``            in      2                    R: response
``m_axi_rlast``            in      1                    R: last beat of the burst
``m_axi_rvalid``           in      1                    R: valid
``m_axi_rready``           out     1                    R: ready; high from the second cycle
                                                        after reset
``pool_hold_i``            in      ``NUM_PORTS``        bit ``p`` high: port ``p`` takes no shared
                                                        credit (its own minimum only); driven
                                                        from a register of the requester
``evt_burst_o``            out     ``NUM_PORTS``        bit ``p`` pulses for one cycle, one cycle
                                                        after each AR handshake of a port-``p``
                                                        burst (event counters)
=========================  ======  ===================  =========================================

The requester interface is ``amp_rd_if`` (``rtl/pkg/amp_rd_if.sv``); its header is binding. The
DMA does not use ``cmd_tag`` (it is there for the requester's bookkeeping).

Requester port behaviour
------------------------

Commands
~~~~~~~~

- A command is taken on ``cmd_valid && cmd_ready``. Each port queues up to two commands in
  front of the one being split, and any number of split commands may wait for their data; the
  port may drop ``cmd_ready`` at any time (queue full, or after an abort, see below).
- Commands of one port are served strictly in order: the beats of command ``n+1`` follow the
  last beat of command ``n``. Ports are independent.
- ``cmd_gather = 0``: the command reads ``cmd_len`` bytes from ``cmd_addr + cmd_skip``. Any
  alignment and any length up to ``2^32 - 1`` are legal; ``cmd_addr + cmd_skip`` must be below
  ``2^48``. ``cmd_gather_cnt`` is ignored.
- ``cmd_skip`` (both kinds): the returned stream starts ``cmd_skip`` bytes into the source, so a
  command with skip ``s`` and length ``n`` returns source bytes ``s .. s+n-1``; skipped bytes
  are not read.
- ``cmd_gather = 1``: see *Gather* below.

Return stream
~~~~~~~~~~~~~

- ``rsp_valid``/``rsp_ready`` handshake; ``rsp_valid`` is not withdrawn before it is taken
  (except by abort) and the beat does not change while it waits.
- The bytes of a command appear in order, packed from byte 0 of the first beat. Every beat but
  the last has ``rsp_nbytes = DATA_BYTES``; the last beat has ``rsp_last = 1`` and
  ``1 <= rsp_nbytes <= DATA_BYTES``. Bytes ``rsp_nbytes .. DATA_BYTES-1`` of a beat are
  undefined (not zero): checkers must mask them.
- A command of ``cmd_len = 0`` (gather or not) returns exactly one beat with
  ``rsp_nbytes = 0``, ``rsp_last = 1``, ``rsp_err = 0``, and reads nothing from memory.
- ``rsp_err = 0`` and ``rsp_resp = 2'b00`` on every beat except an error beat.

Errors
~~~~~~

A command fails when an R beat that it needs returns SLVERR or DECERR (``rresp[1] = 1``;
EXOKAY counts as OKAY), or for the gather reasons listed below. A failing command returns:

1. ``floor(B / DATA_BYTES)`` full beats of correct data, where ``B`` is the number of the
   command's stream bytes that precede the failing point: for an error on a data read, the
   stream bytes before the first byte carried by the failing R beat; for an error on a list
   read, the bytes of all entries before the first entry held (even in part) by the failing R
   beat; for the other gather errors below, the bytes of all entries walked before the failing
   entry. The partial remainder is not delivered.
2. Then one error beat: ``rsp_err = 1``, ``rsp_resp`` = the response of the failing beat
   (``2'b10`` SLVERR or ``2'b11`` DECERR), ``rsp_last = 1``, ``rsp_nbytes = 0``, data
   undefined.

The first failing point in stream order decides ``rsp_resp``. A list entry counts at its place
in the walk: a failing list beat whose entries the walk never reaches (the command reaches
``cmd_len`` bytes first) does not fail the command. The DMA stops issuing bursts for the failed
command; bursts already issued drain: their beats are discarded, and each ID is freed only after
its ``rlast`` beat has returned. The port's next command then runs normally.

Gather
~~~~~~

With ``cmd_gather = 1``, ``cmd_addr`` points to a list of ``cmd_gather_cnt`` entries of 16
bytes (``amp_pkg::gather_entry_t``: address bytes 0..7, length bytes 8..11, reserved bytes
12..15, little-endian). The DMA reads the list itself and returns the concatenation of the
entries' bytes, ``cmd_len`` bytes in all, as one command (one ``rsp_last`` at the end; entry
boundaries are invisible in the stream).

A port with ``PORT_GATHER[p] = 0`` has no gather walk (entry buffer, list fetch, skip trim); it
answers a gather command of non-zero length with the error beat of a malformed list (SLVERR,
no data). Its requester never sets ``cmd_gather``: in the server and bring-up port maps the
descriptor fetch, the context restores and the compaction read-back.

- Entries are walked in order. Entry lengths and addresses may be odd; zero-length entries are
  skipped. The entry that reaches ``cmd_len`` bytes is read only up to that point; the data of
  later entries is never read.
- ``cmd_skip``: the stream is the concatenation of the entries from byte ``cmd_skip`` on. An
  entry that lies wholly inside the skip is passed over without reading its data (its list
  entry is still read and checked as below); the entry that holds byte ``cmd_skip`` is read from
  that byte. The entries must cover ``cmd_skip + cmd_len`` bytes. The walker spends one cycle
  on each entry that lies in the skip or holds its end (a skip across many short entries is
  bound by the list reads, as below); the prefix rule of *Errors* counts only returned bytes.
- The list itself is read ahead in pieces of up to two entries (at most four entries fetched
  but not yet walked), never past entry ``cmd_gather_cnt - 1``. List entries after the one
  that completes ``cmd_len`` may therefore be read; their data is not.
- The list address must be a multiple of 16. Reserved bytes are ignored.
- Gather errors (error beat as above; no list or data read is issued once the DMA has seen the
  failure, reads issued before it drain):

  - ``cmd_addr`` not a multiple of 16: SLVERR, nothing is read;
  - the entries end (all ``cmd_gather_cnt`` walked, or ``cmd_gather_cnt = 0``) before
    ``cmd_skip + cmd_len`` bytes: SLVERR;
  - an entry whose address has bits 63..48 not zero (also a zero-length entry), when the walk
    reaches it: DECERR;
  - SLVERR or DECERR on a list read or a data read: that response.

- Gather rate: full bandwidth while entries are long; with short entries the walker is bound
  by the list latency, about four entries per read latency.

Abort and idle
~~~~~~~~~~~~~~

- ``abort`` is a one-cycle pulse. At the end of the cycle in which ``abort = 1``, the port drops
  every command it holds: queued, being split, and waiting for data, including a command
  accepted in that same cycle. A beat handshaken in that cycle counts as delivered.
- From the next cycle, ``rsp_valid`` stays low and ``cmd_ready`` stays low until the port has
  drained: every burst it issued has returned its ``rlast`` beat (the beats are discarded) and
  its IDs are free. ``idle`` then rises and ``cmd_ready`` returns. No beat of an aborted command
  is ever delivered after the abort cycle.
- ``idle`` is high exactly when the port holds no command (none queued, none being split, no
  beat waiting to be returned or taken) and no burst outstanding, and no abort drain is in
  progress. It is low from the cycle after a command is accepted until the cycle after the
  command's last beat is taken. An abort on an idle port still drops ``cmd_ready`` and ``idle``
  for one cycle.

AXI behaviour
-------------

- Each command (or gather entry, or list piece) becomes INCR bursts of 1 to 8 beats of full
  width. ``ARADDR`` is the beat-aligned address; the bursts of a byte range cover the beats
  from the one holding its first byte to the one holding its last byte. A burst never crosses
  a ``8 * DATA_BYTES`` boundary (256 B server, 128 B bring-up), hence never a 4 KiB boundary;
  an unaligned range starts with a short burst up to that boundary.
- IDs come from a free list; an ID is reused only after every beat of its previous burst has
  returned and been read out of (or discarded from) the reorder buffer. At most
  ``OUTSTANDING`` bursts, and at most ``PORT_CAP[p]`` bursts of port ``p``, are allocated at
  once.
- R beats may return in any order across IDs; beats of one ID return in order (AXI rule).
  ``m_axi_rready`` is always high: space for every beat of every outstanding burst is reserved.
  The DMA expects ``rlast`` on beat ``arlen`` of each burst and never more beats than asked.
- At most one AR per cycle; bursts of different ports are arbitrated round robin.

Credits and throughput
----------------------

A credit covers both an outstanding burst and its reorder-buffer space (an ID owns eight beats
of the buffer); each port also has its own output buffer. A port that stops taking data holds
at most ``PORT_CAP[p]`` credits and its own output buffer; its beats wait in its own credits'
reorder-buffer rows, so R is never refused and other ports' returns never wait behind it. The
other ports keep at least their reserved minimum and share what is left of the pool; their
rate is bounded by their credits and by the AXI bandwidth, which the ports share (one R beat per
cycle in, one reorder-buffer read per cycle out).

An ID is held from one AR handshake to the next AR handshake that reuses it: about
``L + 7 + T`` cycles for an 8-beat burst, with ``L`` the read latency (AR handshake to first R
beat), 7 more beats, and ``T`` about 6 cycles of DMA pipeline (R capture, arrival table, head
row, read grant, registered release, allocation into the AR register). A port streams at the
full ``DATA_BYTES`` per cycle when it holds ``c`` credits with ``8 * c >= L + 7 + T``; a port
that consumes ``r`` bytes per cycle needs ``c >= r * (L + 7 + T) / (8 * DATA_BYTES)``. With
``L = 200``: ``(200 + 13) / 8`` gives 27 credits for full rate; 26 give about 97 %, above the
95 % target (design figures; the unit testbench measures them). A compress feeder of the
server (8 B/cycle, 32-byte beats) needs 7 credits at ``L = 200``; one of bring-up (4 B/cycle,
16-byte beats) needs 4 at ``L = 100`` (``4 * 113 / 128 = 3.5``). Minimums and caps are chosen by
the integrator (*Parameters*).

Measured on a snapshot of this release (top-level tests, fixed seeds): four server compress
lanes streaming at 200-cycle memory read 31.90 B/cycle together (99.7 % of 32); a bring-up
compress lane at 100-cycle memory is fed at its 4 B/cycle (3.99 B/cycle doorbell to record of
a 512 KiB job). The unit bench ran its fixed-share, skip and credit-pool tests on both widths.

Timing
------

- Latency from the R beat that completes an output beat to ``rsp_valid`` of that beat: 9
  cycles when the port's output FIFO is empty and the read arbiter is free.
- Command handshake to ``ARVALID`` of its first burst, idle port: about 5 cycles.
- Zero-length command, idle port: ``rsp_valid`` 13 cycles after the command handshake.
- Port throughput, when its credits suffice and ``rsp_ready`` stays high: one beat per cycle,
  except one bubble cycle at the end of a command whose last AXI beat produces two output
  beats.

Microarchitecture
-----------------

::

   port p:  cmd FIFO(2) -> gather walker -> command splitter --burst req--+
               ^ list entries   | cancel      | empty entries            |
               |                v             v                          v
               |            burst queue (RAM FIFO) <--- push on grant -- AR issue:
               |                 |                                     RR arbiter, ID free
               |                 v                                     list, AR register
               |            return control (head, beat index, fill,    |
               |             credits, discard/drain)                   v  AXI AR
               |                 | ROB read request                       AXI R
               |                 v                                      |
   shared:     +---- S1 <-- ROB read arbiter -> reorder buffer RAM <----+ R capture,
                     |                          (ID x beat)               arrival table
                     v
                 rotate (2 stages, shared) -> port p: merge + residue -> output FIFO -> rsp

Submodules (``rtl/rdma/``):

``amp_rdma_walker`` (per port)
  Command FIFO (two entries) and gather walker. A plain command passes as one sub-command per
  cycle. A gather command is expanded: list fetches (sub-commands of kind LIST, up to two
  entries, only when the four-entry entry buffer has room for them, so that list data at the
  head of the return order can always be taken), then one DATA sub-command per non-empty
  entry, the one that reaches ``cmd_len`` truncated and marked *command last*. Error and
  zero-length ends are EMPTY sub-commands carrying the response. Each command gets a sequence
  number; list beats come back tagged with the sequence number of their command, and beats of
  an older command (read ahead, then not needed) are dropped. A failed list read arrives as
  one error entry in the entry buffer (no more list fetches after it); the walk ends there with
  an EMPTY entry carrying the response, after the data of every earlier entry, which gives the
  exact prefix rule without a search. Skip: a plain command's address is ``cmd_addr +
  cmd_skip``, added when the command enters the FIFO. A gather walk keeps the bytes still to
  skip; while it is not zero, the head entry is trimmed in its own cycle (compare, the two
  subtractions and the 48-bit address add in parallel from registers): an entry within the
  skip leaves the buffer without a sub-command, the entry that holds the skip's end is
  rewritten in place to start at that byte, and the next cycle walks it as usual.

``amp_rdma_split`` (per port)
  Turns a sub-command into bursts: it computes the first and last beat addresses once (one
  48-bit add per sub-command, registered), then offers one burst at a time: up to the next
  ``8 * DATA_BYTES`` boundary or the last beat. Each burst carries, for the return side, the
  byte offset of the first valid byte in its first beat and the end of valid bytes in its last
  beat. EMPTY sub-commands are pushed to the burst queue directly, without AXI traffic.

``amp_rdma_issue`` and ``amp_rdma_idfree`` (shared)
  A round-robin arbiter picks one burst request per cycle among ports that have a burst, a free
  credit (see *Parameters*) and room in their burst queue. The lowest free ID is
  taken from a bitmap free list (several IDs may be freed per cycle, one per port; frees take
  effect one cycle later), the burst enters a two-entry AR register slice, its entry enters
  the port's burst queue and its row of the arrival table is cleared. The credit counters
  (``in_use[p]`` per port, and the shared credits in use) are updated from the allocation and
  the registered releases; an allocation above the port's minimum takes a shared credit, a
  release above it returns one. Because at most ``OUTSTANDING`` credits are ever held, a port
  with a credit always finds a free ID.

``amp_rdma_rob`` (shared)
  R capture register; arrival table of ``OUTSTANDING`` rows (beats arrived OK, error seen,
  error response, ``rlast`` seen), updated one beat per cycle; the reorder-buffer RAM
  (``amp_ram_1r1w``, ``OUTSTANDING * 8`` words of ``DATA_BYTES * 8`` bits, address
  ``{ID, beat}``), written by every OK beat; beats after an error beat of the same burst are
  not written. A round-robin arbiter grants one return item per cycle to the ports (a
  reorder-buffer read, or a token without data); the grant is registered and the RAM read the
  next cycle.

``amp_rdma_retctl`` (per port)
  Burst queue (``amp_rdma_fifo`` on ``amp_ram_1r1w``, ``PORT_CAP[p] + 1`` words plus the
  RAM output register) and the head burst register, with its arrival-table row registered
  (refreshed every cycle, loaded with the next entry's row when the head pops, so that
  consecutive bursts stream without a bubble). Each cycle the head either: issues a read of
  beat ``k`` when it has arrived (data beats need two free output credits); issues an error
  token when beat ``k`` is the failing beat of a data burst (then enters discard), or an error
  list item to the walker for a list burst (then drops the rest of that burst only); issues an
  end or error token
  for an EMPTY entry; or, in discard or abort drain, waits for ``rlast`` of the head burst and
  frees its ID without reading. It tracks the output fill level (bytes pending in the
  residue) from the byte counts alone, so it knows for each data beat the rotate amount and
  whether it makes zero, one or two output beats; after a beat that makes two, the port skips
  one grant. Output credits count free places in the port's output FIFO including beats in
  flight. On an error it raises a cancel (command sequence number) that stops the walker and
  splitter from issuing more of that command; they end it with one EMPTY *command last*
  entry.

``amp_rdma_rot`` (shared)
  Byte rotator, two register stages (low two bits of the rotate amount, then the rest), so
  that the command's byte lands at the fill position of the port's residue.

``amp_rdma_pack`` (per port)
  Merge stage: bytes below the fill level come from the residue register, the others from the
  rotated beat; a full beat is written to the output FIFO (``amp_rdma_fifo``, 8 words plus the
  RAM output register, which drives ``rsp_*``), the rotated beat becomes the new residue.
  End tokens flush the residue; error tokens write the error beat and clear it.

``amp_rdma_fifo``
  FIFO on ``amp_ram_1r1w`` whose RAM output register is the FIFO head (first-word
  fall-through, two cycles from push to head, one pop per cycle), with a synchronous flush.

Pipeline of a data beat: R capture (1) -> arrival table and RAM write (1) -> head row
registered (1) -> grant (registered, 1) -> RAM read (1) -> rotate (2) -> merge into the output
FIFO RAM (1) -> FIFO head (1).

Error and abort handling
~~~~~~~~~~~~~~~~~~~~~~~~

Every command has exactly one burst-queue entry marked *command last* (its last burst, or an
EMPTY entry). Discard mode ends when that entry is retired, so the return side always finds
the end of the failed command without a search. The walker and splitter check the cancel
against the sequence number of the sub-command they hold; a sub-command of a cancelled command
is replaced by the EMPTY entry if it carried *command last*, else dropped.

Abort flushes the command FIFO, walker, splitter, merge stage and output FIFO at the end of the
abort cycle and puts the return control in drain: it retires every burst-queue entry, freeing
each ID once its ``rlast`` beat has arrived, and drops items still in the shared pipeline. Drain
ends when the burst queue, head register and pipeline hold nothing of the port.

Assertions
----------

Bound checkers in ``dv/sva/rdma/`` (file list ``rdma_sva.f``; ``amp_rdma_bind.sv`` binds them
at compilation-unit scope):

- ``amp_rdma_axi_sva`` (on ``amp_rdma``, from the bus alone): AR payload stable while
  ``arvalid && !arready``; ``arlen`` at most 7; full-width INCR; ``araddr`` beat-aligned; no
  burst across 4 KiB; ARID below ``OUTSTANDING`` and unique among outstanding bursts; R beats
  only for outstanding IDs, ``rlast`` exactly on beat ``arlen``; ``rready`` high after reset.
  Covers: ``OUTSTANDING`` bursts outstanding, SLVERR and DECERR beats.
- ``amp_rdma_idfree_sva``: allocation of a free ID for a port with a credit; release of an
  allocated ID, never one ID twice in a cycle; per-port credit counters within
  ``0 .. PORT_CAP[p]``; shared credits in use at most ``POOL`` and equal to the sum of the
  ports' use above their minimums; held plus free IDs equal ``OUTSTANDING``. Covers: a port at its
  cap, the pool fully in use.
- ``amp_rdma_idle_sva`` (on ``amp_rdma``): a port that is idle holds no credit, except the
  one ID whose release is registered in that cycle (requesters that wait for ``idle`` before
  another port of theirs reads rely on it, *Read credits and waits*). Covers: idle in the cycle
  of the last release.
- ``amp_rdma_fifo_sva`` (every burst queue and output FIFO): no push without room, no pop of an
  empty FIFO, count within capacity. Covers: full.
- ``amp_rdma_walker_sva``: command FIFO popped only when not empty; gather entry buffer never
  overflows (list beats only for reserved entries) or underflows; sub-command stable while it
  waits. Covers: entry buffer full, gather error end.
- ``amp_rdma_retctl_sva``: output credits within the capacity, never spent beyond what is
  left; items in the shared pipeline at most five; IDs freed only for burst entries; reads only
  of arrived beats; cancel only while discarding. Covers: error beat issued, discard, abort
  and drain with bursts queued, output credits exhausted.
- ``amp_rdma_pack_sva``: no item while a second end beat is written; ``rsp_*`` stable while
  ``rsp_valid && !rsp_ready`` (except on abort); error beats are last, zero bytes, SLVERR or
  DECERR; other beats have ``rsp_resp = 0`` and are full unless last. Covers: two-beat command
  end, return stream waiting.

Notes for the unit testbench
----------------------------

- Expected data comes from the memory model: the command's bytes (or the gather entries'
  bytes) in order, packed from byte 0, ``DATA_BYTES`` per beat; mask bytes at and above
  ``rsp_nbytes``.
- Check AR rules on every burst (size, INCR, length <= 8 beats, no 4 KiB crossing, alignment,
  ID not in use), that every ID's burst gets all its beats before the ID reappears on AR, and
  the per-port cap: ``evt_burst_o`` names the port of each AR handshake (one cycle later);
  bursts of port ``p`` between AR handshake and ``rlast`` never exceed ``PORT_CAP[p]`` (a
  lower bound of what the DMA holds, since an ID is released only after its beats leave the
  buffer).
- Errors: expect the full-beat prefix rule above (exact in every case), then the single error
  beat; the next command of the port must be correct.
- Abort: after the pulse, expect no beat of the aborted commands, ``cmd_ready`` low until
  ``idle``, and all the port's IDs back (no ID reused while a beat of its old burst is still to
  come).
- Independence: with one port's ``rsp_ready`` held low, the other ports keep their rate.
- Credit pool: with one port's ``rsp_ready`` held low, it holds at most ``PORT_CAP[p]`` bursts;
  every other port still gets its ``PORT_MIN`` and returns its data.
- Throughput: one port with ``PORT_CAP >= 26`` (and the pool free), 200-cycle latency, no
  backpressure, long
  command: at least ``0.95 * DATA_BYTES`` bytes per cycle.
