"""Backpressure and latency settings of the inflate-lane bench."""


class Timing:
    """Backpressure and latency settings (probabilities per cycle, latencies in cycles)."""

    def __init__(self, job_gap=0.0, cmd_stall=0.0, rd_lat=(2, 12), rd_gap=0.0, wr_open_stall=0.0,
                 wr_stall=0.0, sts_lat=(1, 20), done_stall=0.0, burst=1):
        self.job_gap = job_gap
        self.cmd_stall = cmd_stall
        self.rd_lat = rd_lat
        self.rd_gap = rd_gap
        self.wr_open_stall = wr_open_stall
        self.wr_stall = wr_stall
        self.sts_lat = sts_lat
        self.done_stall = done_stall
        self.burst = burst

    @classmethod
    def none(cls):
        return cls(rd_lat=(2, 2), sts_lat=(1, 1))

    @classmethod
    def random(cls, p=0.3, burst=4):
        return cls(job_gap=p, cmd_stall=p, rd_lat=(1, 60), rd_gap=p, wr_open_stall=p,
                   wr_stall=p, sts_lat=(1, 80), done_stall=p, burst=burst)
