"""Monitor of the queue manager's fetch and dispatch at the top level, for the QoS order tests.

``QosWatch`` samples, once per core cycle after the clock edge:

- the queue manager's debug outputs (queue manager page, "Debug outputs"): ``JOB_CACHED``
  (``qm_evt_cached``: a descriptor entered the cache, with its queue and ``job_id``) and
  ``JOB_DISPATCH`` (``qm_evt_disp``: a job was handed to a unit, with its queue, tag, ``job_id``
  and inflate lane), as ``(cycle, qid, job_id)`` and ``(cycle, qid, job_id, ilane)``;
- the handshakes of the inflate-lane dispatch ports (``ijob[l]``), as ``(cycle, qid)``, to
  cross-check the events;
- the commands of the descriptor fetch port (``desc_rd``, read DMA port 0 at the top level:
  ``rd[0]``), as ``FetchCmd``: address, byte length, the cycle its valid was first seen, the
  handshake cycle and how many cycles valid had been low before it rose.

Cycles count core clock edges from the monitor's start.
"""

from dataclasses import dataclass
from typing import List, Tuple

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

RD_QM = 0  # read DMA port of the queue manager's descriptor fetch (amp_top)


@dataclass
class FetchCmd:
    addr: int
    nbytes: int
    t_valid: int  # first cycle with cmd_valid for this command
    t_hs: int  # handshake cycle
    quiet: int  # cycles with cmd_valid low just before t_valid


class QosWatch:
    def __init__(self, dut, ilanes: int):
        self.clk = dut.core_clk_i
        try:
            self.cached = (dut.qm_evt_cached, dut.qm_evt_cached_qid, dut.qm_evt_cached_job_id)
            self.disp = (dut.qm_evt_disp, dut.qm_evt_disp_qid, dut.qm_evt_disp_job_id,
                         dut.qm_evt_disp_ilane)
            self.ijob = [(dut.ijob[l].valid, dut.ijob[l].ready, dut.ijob[l].qid)
                         for l in range(ilanes)]
            rd = dut.rd[RD_QM]
            self.cmd = (rd.cmd_valid, rd.cmd_ready, rd.cmd_addr, rd.cmd_len)
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach the queue manager's events, ijob[] or rd[] at "
                                 f"the top level: {exc}")
        self.cycle = 0
        self.cached_evts: List[Tuple[int, int, int]] = []
        self.disp_evts: List[Tuple[int, int, int, int]] = []
        self.handshakes: List[Tuple[int, int]] = []
        self.fetches: List[FetchCmd] = []
        cocotb.start_soon(self._run())

    async def _run(self):
        low = 1 << 30  # cycles with cmd_valid low
        t_valid = None
        cv, cr, ca, cl = self.cmd
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.cycle += 1
            t = self.cycle
            if int(self.cached[0].value):
                self.cached_evts.append((t, int(self.cached[1].value), int(self.cached[2].value)))
            if int(self.disp[0].value):
                self.disp_evts.append((t, int(self.disp[1].value), int(self.disp[2].value),
                                       int(self.disp[3].value)))
            for v, r, q in self.ijob:
                if int(v.value) and int(r.value):
                    self.handshakes.append((t, int(q.value)))
            if int(cv.value):
                if t_valid is None:
                    t_valid, quiet = t, low
                if int(cr.value):
                    self.fetches.append(FetchCmd(int(ca.value), int(cl.value), t_valid, t, quiet))
                    t_valid, quiet = t + 1, 0  # a next command in the queue is valid at once
                low = 0
            else:
                t_valid = None
                low += 1
