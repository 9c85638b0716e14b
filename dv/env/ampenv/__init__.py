"""pyuvm/cocotb environment of the Amphora-CDE top level (amp_top).

Import it with ``dv/env`` and ``dv/model`` on ``sys.path`` (the top-level runner does).
"""

from . import regs
from .base_test import AmpBaseTest
from .burst import AmpBurst
from .clocks import AmpClocks
from .driver import AmpDriver
from .env import AmpEnv
from .err_map import AmpErrMap, AmpErrRange
from .host_mem import AmpHostMem
from .job_entry import AmpJobEntry
from .mem_map import AmpMemMap
from .msi_monitor import AmpMsiMonitor
from .pause import AmpPause
from .queue_state import AmpQueue
from .record_monitor import AmpRecordMonitor
from .reg_agent import AmpRegAgent
from .resets import AmpResets
from .scoreboard import AmpScoreboard
from .tb_config import AmpTbConfig
from .watchdog import AmpWatchdog

__all__ = [
    "AmpBaseTest", "AmpBurst", "AmpClocks", "AmpDriver", "AmpEnv", "AmpErrMap", "AmpErrRange",
    "AmpHostMem", "AmpJobEntry", "AmpMemMap", "AmpMsiMonitor", "AmpPause", "AmpQueue",
    "AmpRecordMonitor", "AmpRegAgent", "AmpResets", "AmpScoreboard", "AmpTbConfig",
    "AmpWatchdog", "regs",
]
