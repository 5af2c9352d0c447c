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
