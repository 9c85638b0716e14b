Register unit (csr)
===================

The ``csr`` unit is the block's register path: an AXI4-Lite subordinate on ``reg_clk``, one
request/response crossing to ``core_clk``, and the register file that holds the global registers
and decodes the queue-register window and the debug window. The register map and the response
rules are on the register map page; this page describes how the unit implements them.

Structure
---------

.. code-block:: text

   reg_clk                         |  core_clk
                                   |
   s_axil_* --> amp_csr_axil ---req--> amp_cdc_handshake --> amp_csr_regfile --> qm_csr
                (AW, W, AR hold,   |   (bundled data,        (global registers,  (amp_csr_if,
                 one access)  <--rsp-- toggles synced)        window decode)      queue window)
                                   |
   amp_csr_rst_hs (reg side) <--req/ack--> amp_csr_rst_hs (core side)
                                   |
                                   |   irq_evt_i, qerr_i, idle_i --> amp_csr_regfile
                                   |   amp_csr_regfile --> enable_o, cycle_o, irq_o

Modules (one per file, all in ``rtl/csr``):

- ``amp_csr``: unit top; checks the parameters at elaboration and connects the parts.
- ``amp_csr_axil``: the AXI4-Lite subordinate (``reg_clk``).
- ``amp_csr_rst_hs``: one side of the reset handshake of the crossing; one instance per clock
  domain.
- ``amp_csr_regfile``: the register file and window decode (``core_clk``).
- The crossing is the common cell ``amp_cdc_handshake`` (source side ``reg_clk``, destination
  side ``core_clk``).

Request and response of the crossing
------------------------------------

The request is 53 bits, ``{we, addr[15:0], wdata[31:0], wstrb[3:0]}`` (``wdata`` and ``wstrb``
are 0 for reads); the response is 34 bits, ``{rdata[31:0], resp[1:0]}`` with the AXI response
code (OKAY, SLVERR or DECERR; ``rdata`` 0 for writes and for error responses). The crossing
holds both stable while its toggles cross, so only the two toggles pass through synchronizers.

AXI4-Lite subordinate (amp_csr_axil)
------------------------------------

- Three holding registers, for the write address, the write data (with strobes) and the read
  address. ``AWREADY``, ``WREADY`` and ``ARREADY`` are high while the matching holding register
  is empty; they are driven from flops and do not depend on the valid inputs. AW and W are
  accepted independently, in either order and in the same or different cycles.
- One access at a time. A write is ready when both its address and its data are held; a read
  when its address is held. When a write and a read are both ready, they alternate: the one of
  the other kind than the last access served goes first. The holding registers of the access
  being served are emptied when its request enters the crossing, so the next address and data
  may be accepted while the access is in flight.
- States (``axil_state_e``): ``AXIL_IDLE`` (choose and issue an access), ``AXIL_WAIT`` (request
  in the crossing), ``AXIL_BRESP`` (``BVALID`` until ``BREADY``), ``AXIL_RRESP`` (``RVALID``
  until ``RREADY``). ``BRESP``, ``RRESP`` and ``RDATA`` come from flops and stay stable until
  the handshake.
- ``AWPROT`` and ``ARPROT`` are not used.

Register access latency, by construction: about 2 ``reg_clk`` cycles to issue, 3 ``core_clk``
cycles for the request toggle to be seen, 2 ``core_clk`` cycles in the register file for a global
register (more for the queue window, by the queue manager's latency), 3 ``reg_clk`` cycles for
the response toggle to be seen, and 1 to present the response. In a simulation with ``reg_clk``
at 200 MHz and ``core_clk`` at 500 MHz, a global register read took 35 ns (7 ``reg_clk`` cycles)
from ``ARVALID`` to ``RVALID``.

Resets
------

``reg_rst_ni`` and ``core_rst_ni`` (already synchronized to their clocks) may be asserted together
or separately, at any time and under traffic, within the limit below. The register file's registers
are reset by ``core_rst_ni`` only and the subordinate's state by ``reg_rst_ni`` only; the two
halves of the crossing, however, are always reset together, because a half that kept its toggle
state while the other was reset would see a false request or a false response: a core-side reset
would otherwise replay the last request or return a stale response to the next reg-side access, and
a reg-side reset would leave an answer for an access that no longer exists.

``amp_csr_rst_hs`` runs a four-phase reset handshake in each direction. Each side has a reset
request flop ``req`` and returns, as its acknowledge, its synchronized copy of the other side's
``req``. A side's state (``rst_hs_state_e``):

- ``RSTHS_REQ``: entered on the local reset; ``req = 1``; waits until the acknowledge of the
  other side is seen high.
- ``RSTHS_DONE``: ``req = 0``; waits until that acknowledge is seen low again.
- ``RSTHS_RUN``: normal operation.

A side's half of the crossing is held in reset while its local reset is asserted, while it is
not in ``RSTHS_RUN``, and while it acknowledges a request of the other side. So each half
leaves reset only after the other half has been reset and has itself left reset, and the
toggles of both halves restart from 0; a request issued by one half while the other is still
in reset is then seen as new by the other half, as it is. Every signal crossing here is a
level held by a four-phase handshake and passes through ``amp_cdc_sync``. The synchronized copy
of the other side's ``req`` resets to 1 (during the local reset the half is in reset, which is
what the acknowledge states) and the synchronized acknowledge resets to 0 (a side must see a
fresh acknowledge after its own reset).

Limit: once a reset has been released, neither domain's reset may be asserted again until both
sides have finished that reset's handshake (both in ``RSTHS_RUN``, about 6 ``reg_clk`` plus 6
``core_clk`` cycles after the release), unless the other domain's reset is asserted at the
time. A reset asserted earlier can raise ``req`` while the old acknowledge is still high: the
side can take it as the answer to the new request and run again while the other side, having
seen the short low of ``req``, resets its half once more for the new request, so that a toggle
reset there can show as a request or a response. The two resets asserted in any order and
overlap, each held or released at any time, are covered.

The toggle that each half sends (the request toggle of the ``reg_clk`` half, the acknowledge
toggle of the ``core_clk`` half) is not reset with the rest of its half. It keeps its value
through the local reset and is reset only while the other half is known to be held in reset
until it sees a later change from this side (``peer_held_o`` of ``amp_csr_rst_hs``, the toggle
resets ``src_tgl_rst_ni`` and ``dst_tgl_rst_ni`` of ``amp_cdc_handshake``):

- while the side, in ``RSTHS_RUN``, acknowledges a request of the other side: the other half
  stays in reset until it has seen that acknowledge fall;
- in the cycle the side's own request is acknowledged (``RSTHS_REQ`` to ``RSTHS_DONE``): the
  other half stays in reset until it has seen ``req`` fall, which leaves at the same edge as
  the toggle's reset.

The other half's synchronizer of the toggle is itself held in reset over that time and starts
to sample it only after two synchronizer stages have passed ``req`` or the acknowledge, at
least one period of the other clock after the toggle's reset left (the crossing's maximum
delay, synthesis page, "Constraints"). So a reset of one domain never shows in the other half
as a toggle event: the ``reg_clk`` half never takes the reset of the acknowledge toggle for a
response, and the ``core_clk`` half never takes the reset of the request toggle for a request,
whatever the latencies of the two synchronizers that carry the toggle and the reset request.

What happens to an access in flight:

- ``reg_rst_ni`` asserted: the subordinate's state is reset and the access is lost (the AXI4-Lite
  manager on ``reg_clk`` is reset with it). A write that had entered the crossing before the
  reset is performed if its request toggle reaches the register file before the reset request
  does, and is not performed otherwise. The reset never makes the register file perform an
  access again (the request toggle keeps its value until the ``core_clk`` half is in reset).
- ``core_rst_ni`` asserted: the register file's registers take their reset values. The
  subordinate sees its half of the crossing go into reset and answers the access in flight with
  SLVERR (read data 0), whether or not the register file had performed it. The one exception
  is an access the register file had already answered before the reset: its acknowledge toggle
  may reach the subordinate before the reset does, and the access then gets that answer
  (the response and read data the register file sent for it). A reset never produces a
  response of its own, so no access is answered with another access's data.
- While the subordinate's half of the crossing is in reset (from either reset until the reset
  handshake has finished, about 6 ``reg_clk`` plus 6 ``core_clk`` cycles after the later of the
  two releases), accesses are accepted and answered at once with SLVERR and read data 0, with no
  effect, so the register bus never hangs on a ``core_clk`` domain that is held in reset.
- A queue-window access that the register file had forwarded to the queue manager when the
  crossing was reset is completed on ``amp_csr_if`` (the queue manager answers every accepted
  request) and its response is discarded; the register file takes the next request only after
  that response, so a late response is never given to a later access.

Register file (amp_csr_regfile)
-------------------------------

States (``rf_state_e``):

- ``RF_IDLE``: a pending request of the crossing is decoded and, for a global register or an
  error response, performed in this cycle: write effects take place at the end of the cycle, and
  the read data and response code are registered.
- ``RF_RESP``: the registered response is returned to the crossing (one-cycle pulse).
- ``RF_QREQ``: the forwarded request is presented on ``amp_csr_if`` (``req_valid`` until
  ``req_ready``; the request fields come from flops and are stable).
- ``RF_QWAIT``: waits for ``rsp_valid``; ``rsp_rdata`` and ``rsp_err`` are registered and
  returned as OKAY or SLVERR in ``RF_RESP``. A response in the same cycle as ``req_ready`` is
  also taken.

If the crossing's core half is reset while the state is not ``RF_IDLE``, an abandon flag is set
and ``RF_RESP`` returns nothing; the flag clears in ``RF_IDLE``.

Window decode (combinational in ``RF_IDLE``, from the request flops of the crossing):

- ``addr[15:6] == 0``: the global block; word ``addr[5:2]`` 0 to 13 is mapped, 14 and 15 are
  DECERR.
- ``addr[15:12] == 1``: queue ``q = addr[11:6]``; mapped when ``q < NUM_QUEUES`` and the offset
  ``addr[5:0] <= 0x27`` (words 0x00 to 0x24), else DECERR.
- ``addr[15:12] == 2``: the debug and performance block; mapped are the words the register map
  lists (``DREG_*`` of ``amp_pkg``), ``PERF_SEL[n]`` at 0x400 + 4n and ``PERF_CNT_LO/HI[n]``
  at 0x800 + 8n for ``n < NUM_COUNTERS`` (module parameter, from the top); every other word
  is DECERR.
- Any other address: DECERR.
- Then, in this order: ``addr[1:0] != 0`` is SLVERR; a write with ``wstrb != 4'b1111`` is SLVERR;
  a write to a read-only global register (ID, VERSION, CONFIG0 to 2, STATUS, QERR_LO/HI,
  CYCLE_LO/HI), to ``QHEAD`` or to a read-only debug register (PERF_INFO, JTRACE_HEAD,
  TRACE_STATUS, TRACE_RD_LO/HI, DBG_STATUS, DBG_RD_DATA_LO/HI) is SLVERR. A mapped queue
  access that passes these checks is forwarded over ``qm_csr`` with its full 16-bit address
  (the queue manager decodes the offset and the queue), a mapped debug access over ``dbg_csr``
  to the debug and performance unit. Both windows share ``RF_QREQ`` / ``RF_QWAIT``; a flop
  set with the forward selects the target whose ``req_ready``, ``rsp_valid`` and response are
  used.
- ``IRQ_STATUS.COUNTER_OVF`` is set by the debug unit's overflow event (``irq_evt_i[1]``).

Global registers:

- ``CONTROL.ENABLE`` drives ``enable_o`` from its flop. ``SCRATCH`` is 32 flops.
- ``IRQ_STATUS`` (2 bits): bit ``i`` is set in a cycle where ``irq_evt_i[i]`` is high and
  cleared by a write with bit ``i`` set; the event wins over a clear in the same cycle.
  ``IRQ_ENABLE`` (2 bits) is RW. ``irq_o`` is a flop loaded every cycle with
  ``|(IRQ_STATUS & IRQ_ENABLE)``.
- ``QERR_LO`` / ``QERR_HI`` read ``qerr_i`` masked to ``NUM_QUEUES`` queues; ``STATUS.IDLE``
  reads ``idle_i``. Both are sampled at the read.
- Cycle counter: 64 bits, two 32-bit halves. The low half increments every cycle; the high half
  increments in the cycle the low half wraps. The wrap is known one cycle early from a
  registered compare (low half equal to 0xFFFFFFFE), so no 64-bit carry chain is in one cycle
  and ``cycle_o = {high, low}`` is consistent in every cycle. A ``CYCLE_LO`` read returns the
  low half and loads the high half into the 32-bit ``CYCLE_HI`` snapshot in the same cycle.

Parameters
----------

``amp_csr`` takes the top-level configuration parameters and checks at elaboration:
``1 <= NUM_CLANES <= 4``, ``CLANE_BYTES`` 4 or 8, ``1 <= NUM_ILANES <= 2``,
``1 <= NUM_QUEUES <= 64``, ``AXI_DATA_W`` 128 or 256, ``HASH_BANKS`` a power of two from 2 to
16, ``HASH_BUCKETS`` a power of two from ``HASH_BANKS`` to 4096, ``CWIN_BYTES`` a power of two
from 256 to 32768, ``TOKBUF_DEPTH`` a power of two from 16 to 16384, ``1 <= RD_OUTSTANDING <=
64``, ``1 <= WR_OUTSTANDING <= 64``. The CONFIG registers report the values.

Assertions
----------

Bound checker modules (``dv/sva/csr``): the subordinate's own handshakes (``BVALID`` and
``RVALID`` held with stable ``BRESP``, ``RRESP`` and ``RDATA`` until the handshake, at most one
response pending, a response only for an accepted access, never ``BVALID`` and ``RVALID``
together), and on ``amp_csr_if`` at the register file: the request held stable until
``req_ready``, at most one request outstanding, ``rsp_valid`` only while one is outstanding. The
crossing itself is checked by the common cell's checker (``dv/sva/common``).
