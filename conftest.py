"""Marks the tests of the known-issues list (dv/known_failures.csv) as expected failures.

Each row is a pytest node-id pattern (fnmatch) and its reason. The tests still run and report;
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
    for item in items:
        for pattern, reason in known:
            if fnmatch.fnmatchcase(item.nodeid, pattern):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
