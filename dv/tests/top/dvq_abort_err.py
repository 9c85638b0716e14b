"""The abort-with-error round of tb_queue_abort_err (register map, "Abort"; requirements, corner
cases: a queue abort or AXI error while the aborted job's reads are still returning and its IDs
are being reused).

``AbortErrRound`` is the round of ``queue_abort.AbortRound`` (its docstring lists the checks,
which all apply unchanged) with the error placed from the observed read traffic instead of at
fixed source offsets:

- Queue A's split job's source reads are watched in the host memory's burst log. Once at least
  two of its bursts are outstanding, the outstanding burst whose data is due last (its AR seen,
  no beat returned, data due at least ``ERR_LEAD`` cycles later) gets a DECERR range over its
  bytes in the error map, which the host memory consults as it returns each beat, and ABORT is
  written at once. So the abort lands while that read is outstanding and its beats return
  DECERR while the aborted job's reads drain.
- One inflate job of queue B meets SLVERR in the middle of its source (as in ``AbortRound``);
  the queue goes on.

Checks added to the round's own: the DECERR burst's AR came before the ABORT write's response
and its last beat after it, it returned DECERR on at least one beat, and the split job's record
is the AXI error record (AXI_RD_ERR / AXI_DECERR) or ABORTED; B's SLVERR range was read and its
record is AXI_RD_ERR / AXI_SLVERR. The times of both error beats against the abort are printed.
"""

from ampenv import regs
from ampenv.dvq_queues import now_ps
from ampmodel.codes import Err, Status
from queue_abort import AbortRound

ERR_LEAD = 100  # cycles: the chosen burst's data is due at least this long after the choice


class AbortErrRound(AbortRound):
    def err_target(self, now):
        """The outstanding split-job burst whose data is due last, if due ERR_LEAD cycles on."""
        out = [b for b in self.outstanding(self.src_reads(self.split), now)
               if b.t_data is None and b.due >= now + ERR_LEAD * self.period]
        return max(out, key=lambda b: b.due) if out else None

    def place_errors(self, rd):
        """B's SLVERR range, in the middle of its inflate job's source (as in AbortRound)."""
        self.bad_b = rd.b_cases[1]
        self.b_err = self.t.mem.err_map.add(self.bad_b.src + len(self.bad_b.data) // 2, 64,
                                            regs.SLVERR, read=True, write=False)

    def expect_errors(self, rd):
        self.jobs.expect_axi_error(self.bad_b, Status.AXI_RD_ERR, Err.AXI_SLVERR)

    async def start(self):
        rd = await self.post_round()
        d = self.t.drv
        mem = self.t.mem
        split = self.split

        def ready():
            now = now_ps()
            return (len(self.outstanding(self.src_reads(split), now)) >= 2
                    and self.err_target(now) is not None)

        await d.wait_until(ready, 100_000, "two outstanding source reads of A's split job, one "
                           f"due {ERR_LEAD} cycles on", poll_cycles=2)
        rd.target = target = self.err_target(now_ps())
        lo = max(target.start, split.src)
        hi = min(target.end, split.src + len(split.data))
        rd.a_err = mem.err_map.add(lo, hi - lo, regs.DECERR, read=True, write=False)
        self.jobs.expect_axi_error(split, Status.AXI_RD_ERR, Err.AXI_DECERR)
        await self.write_abort(rd)
        self.log.info("round %d: DECERR placed on the split job's burst at %#x (id %d, AR %d "
                      "cycles before the ABORT write's response); ABORT written at %d ps with %d "
                      "source bursts of A's split job and %d of A in all outstanding", self.k,
                      target.start, target.axid, (rd.t_abort - target.t_addr) // self.period,
                      rd.t_abort, len(rd.at_abort), len(rd.out_at_abort))
        return rd

    def check_construction(self, rd):
        """The DECERR read was outstanding at the abort and returned the error after it, while
        the aborted job's reads drained; B's SLVERR range was read."""
        target, t_abort, a_err, b_err = rd.target, rd.t_abort, rd.a_err, self.b_err
        assert target.t_addr < t_abort, "test construction: the DECERR burst's AR after ABORT"
        assert target.t_data is not None and target.t_data > t_abort, (
            "test construction: the DECERR burst returned before the ABORT write's response")
        assert a_err.hits > 0 and target.resp == regs.DECERR, (
            f"test construction: the DECERR burst returned no error beat (hits {a_err.hits})")
        rec = self.split.entry.record
        self.log.info("round %d: DECERR beats returned %d cycles after the ABORT write's "
                      "response; split job record status %#x err %#x", self.k,
                      (target.t_data - t_abort) // self.period, int(rec.status), int(rec.err))
        assert b_err.hits > 0, "test construction: B's SLVERR range was never read"
        b_hit = [b for b in self.src_reads(self.bad_b) if b.resp == regs.SLVERR]
        self.log.info("round %d: B's SLVERR burst returned %d cycles after the ABORT write's "
                      "response", self.k, (b_hit[0].t_data - t_abort) // self.period)
        for e in (a_err, b_err):
            self.t.mem.err_map.remove(e)


async def run_abort_err_test(test):
    d = test.drv
    nq = test.cfg.num_queues
    await d.enable()
    ids = (5, 6, 7) if nq >= 8 else (1, 2, 3)
    qa = await d.setup_queue(ids[0], 4, msi=True)
    qb = await d.setup_queue(ids[1], 4, msi=True)
    qc = await d.setup_queue(ids[2], 4, msi=False)
    total = await AbortErrRound(test, qa, qb, qc, 0).run()
    test.log.info("%d ABORTED records; %d records, %d MSI writes", total, test.sb.records,
                  test.sb.msis)
