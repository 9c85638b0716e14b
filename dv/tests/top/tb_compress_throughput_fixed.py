"""Compression throughput of one split job, the requirements' target case, with huff=fixed:
printed in both configurations (the requirements state their 27 B/cycle target for
huff=dynamic, which tb_compress_throughput asserts). The job, the measurement and the checks
are in dv/tests/cases/compress_throughput.py.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import compress_throughput  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Huff  # noqa: E402


@pyuvm.test()
class TbCompressThroughputFixed(AmpBaseTest):
    def settings(self):
        return compress_throughput.settings(403)

    async def body(self):
        await compress_throughput.run(self, Huff.FIXED, None)
