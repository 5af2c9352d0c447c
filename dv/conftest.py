"""pytest configuration for the Churu-XBAR tests."""

import os
import sys
import uuid
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_configure(config):
    config.addinivalue_line("markers", "long: acceptance runs outside the CI time budget")

# One id per pytest run, shared by xdist workers, so tests that share one simulation can tell its records apart
os.environ.setdefault("CHX_TESTRUN_UID", os.environ.get("PYTEST_XDIST_TESTRUNUID") or uuid.uuid4().hex)


def _top_ports(item):
    """Port count of the top-level build a test runs on, or None for a unit or model test."""
    callspec = getattr(item, "callspec", None)
    if callspec is None or "tests" not in item.path.parts:
        return None
    return callspec.params.get("nports")


def pytest_collection_modifyitems(session, config, items):
    # Start the 32-port and 8-port top builds first, then run the unit tests while they build, and leave
    # the other 32-port tests to the end, so that few workers wait on the longest build
    first = {}
    for item in items:
        ports = _top_ports(item)
        if ports in (8, 32) and ports not in first:
            first[ports] = item

    def rank(item):
        if item is first.get(32):
            return 0
        if item is first.get(8):
            return 1
        if "unit" in item.path.parts:
            return 2
        return 4 if _top_ports(item) == 32 else 3

    items.sort(key=rank)
