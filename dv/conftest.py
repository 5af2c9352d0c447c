"""pytest configuration for the Churu-XBAR tests."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_configure(config):
    config.addinivalue_line("markers", "long: acceptance runs outside the CI time budget")
