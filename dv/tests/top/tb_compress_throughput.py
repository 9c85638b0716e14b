"""Compression throughput of one split job, the requirements' target case, with huff=dynamic:
at least 27 input bytes per cycle in the server configuration (asserted there; printed on
bring-up). The job, the measurement and the checks are in dv/tests/cases/compress_throughput.py;
tb_compress_throughput_fixed runs the same job with huff=fixed.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import compress_throughput  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Huff  # noqa: E402

TARGET_BYTES_PER_CYCLE = 27.0  # requirements, huff=dynamic, server


@pyuvm.test()
class TbCompressThroughput(AmpBaseTest):
    def settings(self):
        return compress_throughput.settings(401)

    async def body(self):
        await compress_throughput.run(self, Huff.DYNAMIC, TARGET_BYTES_PER_CYCLE)
