"""Marks the tests of the known-issues list (dv/known_failures.csv) as expected failures, and
orders the tests for a parallel run.

Each row is a pytest node-id pattern and its reason: ``*`` and ``?`` are wildcards, brackets
are literal (node ids carry their parameters in brackets). The tests still run and report;
a listed test that passes shows as XPASS. The list is part of doc/known_issues.rst.

Order: the top-level tests (their runner puts the longest first), then the unit benches, then
the model's self-tests, which need no simulator build. Under pytest-xdist (``--dist load
--maxschedchunk 1``, as make test runs it) each worker starts with two consecutive tests and then
takes the next pending one whenever it starts its last, so the second test of each worker's
first pair is a short model test: it would otherwise wait behind a long one.
"""
import csv
import fnmatch
import os
import pathlib

import pytest

_LIST = pathlib.Path(__file__).parent / "dv" / "known_failures.csv"


def _known_failures():
    rows = []
    with _LIST.open(newline="") as f:
        for row in csv.DictReader(f):
            rows.append((row["test"].strip(), row["reason"].strip()))
    return rows


_FIRST = ("dv/tests/top/", "dv/tests/units/")


def _order(items):
    def rank(item):
        path = item.nodeid
        return next((i for i, p in enumerate(_FIRST) if path.startswith(p)), len(_FIRST))

    items.sort(key=rank)  # stable: each file keeps its own order
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "0"))
    fillers = [i for i in items if rank(i) == len(_FIRST)]
    if workers < 2 or len(fillers) < workers or len(items) < 2 * workers:
        return
    first = [i for i in items if rank(i) < len(_FIRST)][:workers]
    pairs = [x for pair in zip(first, fillers[-workers:]) for x in pair]
    chosen = set(map(id, pairs))
    items[:] = pairs + [i for i in items if id(i) not in chosen]


def pytest_collection_modifyitems(config, items):
    _order(items)
    known = _known_failures()
    matched = set()
    for item in items:
        for pattern, reason in known:
            if fnmatch.fnmatchcase(item.nodeid, pattern.replace("[", "[[]")):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
                matched.add(pattern)
    # A row that names no test of a file collected in full is stale or misspelt: an error, so
    # that a listed failure never turns into a plain failure or a silently dropped entry.
    if config.option.keyword or config.option.markexpr:
        return
    files = {item.nodeid.split("::", 1)[0] for item in items}
    for pattern, _ in known:
        if pattern not in matched and pattern.split("::", 1)[0] in files:
            raise pytest.UsageError(f"dv/known_failures.csv: {pattern} matches no test")
