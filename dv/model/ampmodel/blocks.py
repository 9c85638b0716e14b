"""Block cutting of a segment's token sequence (compression algorithm page, Blocks).

A block takes tokens in order and closes before a token that would make it hold more than
``TB`` tokens or cover more than 65535 source bytes. A segment of zero bytes has no block.
"""

from typing import List, Sequence

from .codes import STORED_MAX
from .compress import Token, token_bytes


def cut_blocks(tokens: Sequence[Token], tb: int) -> List[List[Token]]:
    blocks: List[List[Token]] = []
    cur: List[Token] = []
    covered = 0
    for t in tokens:
        n = token_bytes(t)
        if cur and (len(cur) + 1 > tb or covered + n > STORED_MAX):
            blocks.append(cur)
            cur = []
            covered = 0
        cur.append(t)
        covered += n
    if cur:
        blocks.append(cur)
    return blocks
