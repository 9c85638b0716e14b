"""Marks the tests of the known-issues list (dv/known_failures.csv) as expected failures.

Each row is a pytest node-id pattern and its reason: ``*`` and ``?`` are wildcards, brackets
are literal (node ids carry their parameters in brackets). The tests still run and report;
a listed test that passes shows as XPASS. The list is part of doc/known_issues.rst.
"""
import csv
import fnmatch
import pathlib

import pytest

_LIST = pathlib.Path(__file__).parent / "dv" / "known_failures.csv"


def _known_failures():
    rows = []
    with _LIST.open(newline="") as f:
        for row in csv.DictReader(f):
            rows.append((row["test"].strip(), row["reason"].strip()))
    return rows


def pytest_collection_modifyitems(config, items):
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
