"""An MSI write error, then recovery by the W1C of QSTATUS.ERROR alone (no RING_SIZE rewrite).

Per the register map's queue behaviour and the queue manager page ("Errors"): clearing ERROR
lets the queue fetch again from its fetch pointer, past the jobs dropped by the record flush.
One doorbell posts jobs a (no MSI), b (MSI), c and d (no MSI) on a queue whose MSI address
answers SLVERR: a and b get their records, b's MSI fails (CAUSE MSI_WR, QHEAD stays at b, no
retry), c and d are dropped (with several records of the queue in flight, their records may
land if they were issued while b's writes were in flight; QHEAD does not pass them and they
are not run again); two descriptors posted while the queue is in error are not fetched. After
the W1C of ERROR (with the error range removed) the queue fetches from its fetch pointer: the
descriptors whose reads happened before the error stay dropped, the two posted in error and two
more complete with their records (checked against the model) and MSI writes, and QHEAD ends at
QTAIL. Other queues complete NOP jobs throughout. The checks and helpers are those of
tb_cmpl_write_error.
"""

import pyuvm
import tb_cmpl_write_error as base
from ampenv import regs


@pyuvm.test()
class TbCmplErrorResume(base.TbCmplWriteError):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 1818, "rd_latency": 30, "wr_latency": 20,
                "wr_jitter": 10}

    async def body(self):
        _, B = await self.start()
        await self.reg.write_ok(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR)
        await self.msi_phase(B, regs.SLVERR, restart=False)
        await self.finish(min_other_jobs=3)
