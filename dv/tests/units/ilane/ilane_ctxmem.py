"""Context memory of the inflate-lane bench: models of the context read port (amp_rd_if.dma)
and the context write port (amp_wr_if.dma) on one byte-addressed memory.

Written from the interface headers (amp_rd_if, amp_wr_if), the read DMA and write DMA pages and
the context record format (formats page). Read commands are taken with random ready and served
in order, realigned to byte 0, every beat full but the last, after a programmable latency with
random gaps; bytes never written read as random bytes; an error can be injected on a chosen
beat of the next command (one error beat, the rest of the command dropped); abort drops every
command and holds cmd_ready and idle low for a few cycles. Write streams are opened with random
ready, take data with random ready (never in the open cycle), store the bytes up to the
capacity (dat_full from then on), and return one status after a programmable latency, with an
injected error when asked. Every handshake's payload must hold while it is stalled.

The bench environment calls ``drive`` after each rising edge, ``sample`` in the read-only
phase and ``apply`` with the sampled handshakes at the next edge; ``commands`` and ``streams``
list what each job did on the two ports.
"""

import random
from collections import deque

RD_IN = ("cr_cmd_ready_i", "cr_rsp_valid_i", "cr_rsp_data_i", "cr_rsp_nbytes_i",
         "cr_rsp_last_i", "cr_rsp_err_i", "cr_rsp_resp_i", "cr_idle_i")
WR_IN = ("cw_open_ready_i", "cw_dat_ready_i", "cw_dat_full_i", "cw_sts_valid_i",
         "cw_sts_bytes_i", "cw_sts_overflow_i", "cw_sts_err_i", "cw_sts_resp_i")
INPUTS = RD_IN + WR_IN


class CtxStream:
    def __init__(self, job, addr, cap, tag, cycle):
        self.job = job
        self.addr = addr
        self.cap = cap
        self.tag = tag
        self.open_cycle = cycle
        self.written = bytearray()
        self.given = 0
        self.closed = False
        self.full = cap == 0
        self.sts_taken = False


class CtxMem:
    def __init__(self, env, seed):
        self.env = env
        self.W = env.W
        self.rng = random.Random(seed ^ 0x5A5A)
        self.mem = {}
        self.stall_p = 0.0
        self.lat = (2, 30)
        self.sts_lat = (1, 40)
        self.burst = 1
        self.rd_err_next = None  # (beat index, resp) for the next read command
        self.wr_err_next = None  # resp for the status of the next write stream
        self.reset()

    def reset(self):
        self.cmds = deque()  # [job, beats, ready cycle]
        self.cur = None
        self.drain = 0
        self.idle_delay = 0
        self.cmd_held = None
        self.open_held = None
        self.dat_held = None
        self.stream = None
        self.sts_q = deque()
        self.sts_cur = None
        self.stalls = {k: [0] for k in ("cmd", "gap", "open", "dat")}
        self.idle_now = True

    # Memory -----------------------------------------------------------------------------------
    def write(self, addr, data):
        for i, b in enumerate(data):
            self.mem[addr + i] = b

    def read(self, addr, n):
        out = bytearray()
        for i in range(n):
            b = self.mem.get(addr + i)
            if b is None:
                b = self.rng.getrandbits(8)
                self.mem[addr + i] = b
            out.append(b)
        return bytes(out)

    def _stall(self, key):
        st = self.stalls[key]
        if st[0] > 0:
            st[0] -= 1
            return True
        if self.stall_p and self.rng.random() < self.stall_p:
            st[0] = self.rng.randint(1, self.burst) - 1
            return True
        return False

    # Per cycle --------------------------------------------------------------------------------
    def drive(self, cyc):
        e = self.env
        drive = e.drive
        drive("cr_cmd_ready_i", int(self.drain == 0 and not self._stall("cmd")))
        if self.drain > 0:
            self.drain -= 1
            self.cur = None
        elif self.cur is None and self.cmds:
            c = self.cmds[0]
            if cyc >= c[2] and c[1] and not self._stall("gap"):
                self.cur = c[1][0]
        if self.cur is not None:
            data, nbytes, last, err, resp = self.cur
            drive("cr_rsp_data_i", data)
            drive("cr_rsp_nbytes_i", nbytes)
            drive("cr_rsp_last_i", last)
            drive("cr_rsp_err_i", err)
            drive("cr_rsp_resp_i", resp)
            drive("cr_rsp_valid_i", 1)
        else:
            drive("cr_rsp_valid_i", 0)
        idle = not self.cmds and self.cur is None and self.drain == 0
        if idle and self.idle_delay > 0:
            self.idle_delay -= 1
            idle = False
        self.idle_now = idle
        drive("cr_idle_i", int(idle))
        slots = len(self.sts_q) + (self.sts_cur is not None)
        drive("cw_open_ready_i", int(self.stream is None and slots < 4 and
                                     not self._stall("open")))
        s = self.stream
        ok = s is not None and s.open_cycle < cyc
        drive("cw_dat_ready_i", int(ok and not self._stall("dat")))
        drive("cw_dat_full_i", int(s is not None and s.full))
        if self.sts_cur is None and self.sts_q and cyc >= self.sts_q[0][1]:
            self.sts_cur = self.sts_q.popleft()
        if self.sts_cur is not None:
            st, _, nb, ovf, err, resp = self.sts_cur
            drive("cw_sts_valid_i", 1)
            drive("cw_sts_bytes_i", nb)
            drive("cw_sts_overflow_i", ovf)
            drive("cw_sts_err_i", err)
            drive("cw_sts_resp_i", resp)
        else:
            drive("cw_sts_valid_i", 0)

    def sample(self, v, last):
        """Handshakes of the coming edge; ``v(name)`` reads a DUT output, ``last`` holds the
        inputs driven."""
        e = self.env
        hs = {}
        if v("cr_cmd_valid_o"):
            cur = (v("cr_cmd_addr_o"), v("cr_cmd_len_o"), v("cr_cmd_tag_o"),
                   v("cr_cmd_gather_o"), v("cr_cmd_gather_cnt_o"), v("cr_cmd_skip_o"))
            if self.cmd_held is not None and cur != self.cmd_held:
                e.violation(f"context read command changed while stalled: {self.cmd_held} -> "
                            f"{cur}")
            taken = last["cr_cmd_ready_i"]
            hs["ccmd"] = cur if taken else None
            self.cmd_held = None if taken else cur
        else:
            if self.cmd_held is not None:
                e.violation("context read cmd_valid dropped before cmd_ready")
            self.cmd_held = None
            hs["ccmd"] = None
        hs["crsp"] = bool(self.cur is not None and v("cr_rsp_ready_o"))
        hs["cabort"] = v("cr_abort_o")
        if v("cw_open_valid_o"):
            cur = (v("cw_open_addr_o"), v("cw_open_cap_o"), v("cw_open_tag_o"))
            if self.open_held is not None and cur != self.open_held:
                e.violation(f"context write open changed while stalled: {self.open_held} -> "
                            f"{cur}")
            taken = last["cw_open_ready_i"]
            hs["copen"] = cur if taken else None
            self.open_held = None if taken else cur
        else:
            if self.open_held is not None:
                e.violation("context open_valid dropped before open_ready")
            self.open_held = None
            hs["copen"] = None
        if v("cw_dat_valid_o"):
            nb = v("cw_dat_nbytes_o")
            data = v("cw_dat_data_o")
            if nb < self.W:
                data &= (1 << (8 * nb)) - 1
            cur = (data, nb, v("cw_dat_last_o"))
            if self.dat_held is not None and cur != self.dat_held:
                e.violation("context write beat changed while stalled")
            taken = last["cw_dat_ready_i"]
            hs["cdat"] = cur if taken else None
            self.dat_held = None if taken else cur
        else:
            if self.dat_held is not None:
                e.violation("context dat_valid dropped before dat_ready")
            self.dat_held = None
            hs["cdat"] = None
        hs["csts"] = bool(self.sts_cur is not None and v("cw_sts_ready_o"))
        return hs

    def apply(self, hs, cyc, job):
        e = self.env
        W = self.W
        if hs.get("crsp"):
            beat = self.cur
            self.cur = None
            c = self.cmds[0]
            c[1].popleft()
            if beat[2]:
                self.cmds.popleft()
                self.idle_delay = 1
        if hs.get("ccmd") is not None:
            addr, ln, tag, gather, gcnt, skip = hs["ccmd"]
            if job is None:
                e.violation(f"context read command {hs['ccmd']} with no job in flight")
            else:
                job.ctx_cmds.append(hs["ccmd"])
            if gather or skip:
                e.violation(f"context read command with gather {gather} or skip {skip}")
            self.cmds.append([job, self._beats(addr + skip, ln),
                              cyc + self.rng.randint(*self.lat)])
        if hs.get("cabort"):
            pending = bool(self.cmds) or self.cur is not None
            self.cmds.clear()
            self.cur = None
            self.drain = self.rng.randint(1, 16) if pending else 1
        if hs.get("copen") is not None:
            addr, cap, tag = hs["copen"]
            if job is None:
                e.violation(f"context write open {hs['copen']} with no job in flight")
            self.stream = CtxStream(job, addr, cap, tag, cyc)
            if job is not None:
                job.ctx_streams.append(self.stream)
        if hs.get("cdat") is not None:
            data, nb, last = hs["cdat"]
            s = self.stream
            if s is None:
                e.violation("context write beat with no open stream")
            else:
                if nb > W:
                    e.violation(f"context dat_nbytes {nb} > {W}")
                    nb = W
                b = data.to_bytes(W, "little")[:nb]
                room = s.cap - len(s.written)
                keep = b[:max(room, 0)]
                self.write(s.addr + len(s.written), keep)
                s.written += keep
                s.given += nb
                if len(s.written) >= s.cap:
                    s.full = True
                if last:
                    s.closed = True
                    self.stream = None
                    err = self.wr_err_next
                    self.wr_err_next = None
                    self.sts_q.append([s, cyc + self.rng.randint(*self.sts_lat),
                                       len(s.written), int(s.given > s.cap), int(err is not None),
                                       err or 0])
        if hs.get("csts"):
            self.sts_cur[0].sts_taken = True
            self.sts_cur = None

    def _beats(self, addr, n):
        W = self.W
        fail = self.rd_err_next
        self.rd_err_next = None
        beats = deque()
        src = self.read(addr, n)
        for k in range(0, (n + W - 1) // W):
            if fail is not None and k >= fail[0]:
                break
            chunk = src[k * W:(k + 1) * W]
            pad = self.rng.randbytes(W - len(chunk))
            beats.append((int.from_bytes(chunk + pad, "little"), len(chunk),
                          int(fail is None and (k + 1) * W >= n), 0, 0))
        if fail is not None:
            beats.append((self.rng.getrandbits(8 * W), 0, 1, 1, fail[1]))
        elif n == 0:
            beats.append((self.rng.getrandbits(8 * W), 0, 1, 0, 0))
        return beats

    def busy(self):
        return bool(self.cmds) or self.cur is not None or self.stream is not None or \
            bool(self.sts_q) or self.sts_cur is not None
