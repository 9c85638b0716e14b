"""Random pause generator for cocotbext-axi channels."""

import random


class AmpPause:
    """Infinite iterator of pause flags: True with probability ``p`` each cycle, in runs.

    Runs model a busy subordinate better than independent cycles: a pause run starts with
    probability ``p`` and lasts 1 to ``max_run`` cycles; the long-run fraction of paused cycles
    is then about p * mean_run / (1 + p * (mean_run - 1)).
    """

    def __init__(self, p: float, seed: int, max_run: int = 4):
        if not 0.0 <= p < 1.0:
            raise ValueError("pause probability must be in [0, 1)")
        self.p = p
        self.max_run = max_run
        self.rng = random.Random(seed)
        self._left = 0

    def __iter__(self):
        return self

    def __next__(self) -> bool:
        if self._left > 0:
            self._left -= 1
            return True
        if self.rng.random() < self.p:
            self._left = self.rng.randrange(self.max_run)
            return True
        return False
