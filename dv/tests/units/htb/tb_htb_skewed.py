"""Skewed histograms that force the length limits: Fibonacci literal counts (tree depth 18,
limited to 15), Fibonacci distance counts (depth 18), both together, and literal counts whose
code-length alphabet has a tree deeper than 7. The model's unlimited trees are checked deeper
than the limit, so every case reaches the limit procedure; every result against the model."""

import pyuvm

import htb_cases
from ampmodel import huffman
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


def depth(f):
    order = huffman.sort_symbols(f)
    return len(huffman.tree_bl_count(f, order)) - 1 if len(order) > 1 else 1


@pyuvm.test()
class HtbSkewedTest(HtbBaseTest):
    def timing(self):
        return Timing(tbl_stall=0.2, hdr_stall=0.2, burst=2)

    async def body(self):
        env = self.env
        fl = htb_cases.fib_literals(18)
        fd = htb_cases.fib_distances(19)
        both = (fl[0][:256] + fd[0][256:], fd[1], min(65535, fl[2] + fd[2]))
        both[0][256] = 1
        cl = htb_cases.cl_limit_literals(9)
        cases = [("fibonacci literals", fl), ("fibonacci distances", fd),
                 ("fibonacci both", both), ("code-length limit", cl)]
        for k in range(12, 22):
            cases.append((f"fibonacci literals {k}", htb_cases.fib_literals(k, 7)))
        assert depth(fl[0]) > 15 and depth(fd[1]) > 15 and depth(both[0]) > 15
        for name, hist in cases:
            for huff in (Huff.DYNAMIC, Huff.AUTO):
                lane = self.rng.randrange(self.n)
                env.submit(lane, hist, huff, name=name)
        await env.wait_idle(200000, "skewed")
        cl_plans = [r.plan for r in env.completed if r.name == "code-length limit"]
        assert depth(cl_plans[0].f_cl) > 7 and max(cl_plans[0].len_cl) == 7
        limited = [r for r in env.completed if max(r.plan.len_ll + r.plan.len_d) == 15]
        assert len(limited) >= 6, "too few cases reach the 15-bit limit"
        for r in env.completed:
            if r.huff == Huff.DYNAMIC:
                self.record(f"{r.name}: max length {max(r.plan.len_ll + r.plan.len_d)}, "
                            f"code-length max {max(r.plan.len_cl)}, request to end "
                            f"{r.t_end - r.t_req} cycles")
