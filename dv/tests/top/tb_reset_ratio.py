"""Reset of one clock domain alone under traffic, with the register clock faster than the core
clock (core 250 MHz, register 333 MHz, a non-integer ratio and a phase offset).

The reset handshake of the register crossing and the SLVERR answers while the crossing is held
in reset depend on the ratio of the two clocks; the register unit page lets the resets be
asserted separately at any clock ratio the crossing supports. This runs the sequence and checks
of tb_reset_one_domain (three register-domain resets, three core-domain resets, one with a
400-cycle hold, recovery with new jobs) at that ratio, with another seed.
"""

import pyuvm
import tb_reset_one_domain as base


@pyuvm.test()
class TbResetRatio(base.TbResetOneDomain):
    def settings(self):
        s = super().settings()
        s.update(core_period_ps=4000, reg_period_ps=3000, reg_phase_ps=777, seed=2020)
        return s
