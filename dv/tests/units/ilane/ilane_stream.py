"""One output stream as the bench's write-port model holds it."""


class Stream:
    def __init__(self, job, addr, cap, tag):
        self.job = job
        self.addr = addr
        self.cap = cap
        self.tag = tag
        self.given = 0
        self.written = bytearray()
        self.closed = False
        self.full = cap == 0
        self.sts_taken = False
