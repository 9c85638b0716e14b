"""One decompress job of the inflate-lane bench: stimulus options and observations."""

from ampmodel.codes import Fmt
from ampmodel.descriptor import Descriptor


class Job:
    """One decompress job, its stimulus options and what the lane did with it."""

    def __init__(self, src, fmt, cap=None, name="", first=1, last=1, rd_err=None, wr_err=None,
                 plain=None, gather=0, gather_cnt=0, ctx_addr=0, ctx_rd_err=None,
                 ctx_wr_err=None):
        self.src = bytes(src)
        self.fmt = Fmt[fmt.upper()] if isinstance(fmt, str) else Fmt(fmt)
        self.cap = cap
        self.name = name or f"{self.fmt.name.lower()}{len(self.src)}"
        self.first = first
        self.last = last
        self.rd_err = rd_err  # (beat index, resp) or None
        self.wr_err = wr_err  # resp or None
        self.plain = plain  # input of a zlib-made stream, for the model self-check
        self.gather = gather
        self.gather_cnt = gather_cnt
        self.ctx_addr = ctx_addr  # context record address (stateful jobs)
        self.ctx_rd_err = ctx_rd_err  # (beat index, resp) on the context restore, or None
        self.ctx_wr_err = ctx_wr_err  # resp of the context save's status, or None
        self.exp_record = None  # context record the model expects the job to save
        self.ctx_read_limit = 0  # bytes of the record in memory that the restore may read
        self.ctx_cmds = []  # context read commands of the job
        self.ctx_streams = []  # context write streams of the job
        # Assigned by the environment
        self.tag = 0
        self.qid = 0
        self.job_id = 0
        self.src_addr = 0
        self.dst_addr = 0
        self.exp = None
        self.exp_kind = None
        # Observed
        self.accept_cycle = None
        self.done_cycle = None
        self.first_out_cycle = None
        self.last_out_cycle = None
        self.cmd = None
        self.stream = None
        self.result = None
        self.done = False
        self.hung = False
        self.lost = False

    def desc(self):
        d = Descriptor.decompress(self.src_addr, len(self.src), self.dst_addr, self.cap,
                                  cmpl_addr=0, fmt=self.fmt, job_id=self.job_id,
                                  first=self.first, last=self.last, flag_gather=self.gather,
                                  gather_cnt=self.gather_cnt, ctx_addr=self.ctx_addr)
        return int.from_bytes(d.pack(), "little")

    def __repr__(self):
        return (f"job {self.name} ({self.fmt.name}, src {len(self.src)} B, cap {self.cap}"
                f"{', rd_err ' + str(self.rd_err) if self.rd_err else ''}"
                f"{', wr_err ' + str(self.wr_err) if self.wr_err else ''})")
