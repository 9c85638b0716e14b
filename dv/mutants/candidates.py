"""Candidate lines of the mutant draw: every one-line logic statement of rtl/**/*.sv.

Prints one line per candidate, ``<class> <file>:<line>``, files in sorted order. A candidate is
a whole statement on one line outside comments: a continuous assignment (``assign x = ..;``),
a procedural assignment (``x = ..;``, ``x <= ..;``) or a condition (``if (..)``, ``else if
(..)``, ``.. ? .. : ..`` included in the assignments). Not candidates: comments, blank lines,
declarations (with or without an initializer), parameter checks (``$error``, ``g_check``),
reset conditions (``if (!rst_ni)``: a fault there stops every test at once), generate
conditions (``if (..) begin : g_..``, on parameters),
loop headers, ``begin``/``end``/``case`` lines, module headers and port lists, statements
continued over several lines.

Class: ``control`` when the statement is a condition (``if``/``else if``: it decides what
happens next) or when the assigned name contains one of the control words below (state,
valid/ready, counters, credits, grants, enables, pointers, flags of FSMs and handshakes);
``data`` otherwise (values, addresses, lengths, codes, checksums, fields). The draw is
``candidates.py | shuf --random-source=<(yes SEED)``, walked in order (mutants.csv, header).
"""

import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
DECL = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|input|output|inout|"
                  r"typedef|genvar|automatic|function|endfunction|task|module|endmodule|import|"
                  r"interface|modport|package|struct|enum|amp_\w+_t|\w+_t|\w+_e)\b")
ASSIGN = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w\.\[\]\:\+\-\*\s']*?|\{[^}]*\})\s*(<=|=)"
                    r"(?!=)\s*[^;]+;\s*$")
COND = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(.*\)\s*(begin(\s*:\s*\w+)?)?\s*$")
CONTROL = re.compile(r"(state|_st\b|_st_|fsm|valid|ready|vld|rdy|cnt|count|credit|cred|gnt|"
                     r"grant|req|busy|done|ack|stall|stop|halt|_en\b|_en_|\ben_q|\ben_d|enable|ptr|"
                     r"head|tail|full|empty|last|first|pend|active|idle|mask|lock|abort|free|"
                     r"alloc|open|close|flush|start|wait|push|pop|eob|hold|take|taken|fire|"
                     r"issue|inflight|outst|_sel\b|sel_q|sel_d|level|lvl|^v\d*_|_v\b|_v_q|_v_d)",
                     re.I)


def strip_comment(line: str) -> str:
    return line.split("//", 1)[0].rstrip()


def candidates():
    for path in sorted((REPO / "rtl").rglob("*.sv")):
        rel = path.relative_to(REPO)
        in_block_comment = False
        for n, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw
            if in_block_comment:
                if "*/" not in line:
                    continue
                line = line.split("*/", 1)[1]
                in_block_comment = False
            if "/*" in line and "*/" not in line:
                in_block_comment = True
                line = line.split("/*", 1)[0]
            code = strip_comment(line)
            if not code.strip() or DECL.match(code) or re.match(r"^\s*for\s*\(", code):
                continue
            if re.search(r"\$error|\$fatal|\$display|g_check|g_param|_check\b", code):
                continue
            if re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", code):
                continue
            if COND.match(code) and ": g_" in code:
                continue  # generate condition on parameters, no logic
            if COND.match(code):
                if code.count("(") != code.count(")"):
                    continue
                yield "control", rel, n
                continue
            m = ASSIGN.match(code)
            if not m or code.count("(") != code.count(")"):
                continue
            lhs = m.group(2)
            yield ("control" if CONTROL.search(lhs) else "data"), rel, n


def main() -> int:
    for cls, rel, n in candidates():
        print(f"{cls} {rel}:{n}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
