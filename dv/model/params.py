"""Churu-XBAR package constants for the Python models."""

import os
import re
from pathlib import Path

# Read the package of the RTL under test, which a run can point at another tree
RTL_ROOT = Path(os.environ.get("CHX_RTL_ROOT", Path(__file__).resolve().parents[2]))
PACKAGE = RTL_ROOT / "rtl" / "pkg" / "chx_pkg.sv"

_INT_PARAM = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;")


def _read_package(path=PACKAGE):
    """Return the package's integer-literal localparams as a dict."""
    return {name: int(value) for name, value in _INT_PARAM.findall(path.read_text())}


_PKG = _read_package()

# Read the package widths
PORT_W = _PKG["PORT_W"]
NCLASSES = _PKG["NCLASSES"]
CLASS_HI = _PKG["CLASS_HI"]
CLASS_LO = _PKG["CLASS_LO"]
OCC_W = _PKG["OCC_W"]
CREDIT_W = _PKG["CREDIT_W"]
WEIGHT_W = _PKG["WEIGHT_W"]
PRICE_W = _PKG["PRICE_W"]
STAMP_W = _PKG["STAMP_W"]
AGE_W = _PKG["AGE_W"]
SLOT_W = _PKG["SLOT_W"]
NCONTEXTS = _PKG["NCONTEXTS"]
NITER = _PKG["NITER"]
STAGES = _PKG["STAGES"]
L_MIN = _PKG["L_MIN"]
L_MAX = _PKG["L_MAX"]
GRANT_EST_MAX = _PKG["GRANT_EST_MAX"]
TX_PHASE = _PKG["TX_PHASE"]
COMMIT_CYCLES = _PKG["COMMIT_CYCLES"]
COMMIT_TX_SLOT_AHEAD = _PKG["COMMIT_TX_SLOT_AHEAD"]

# Derive the limits the package spells as all-ones
WEIGHT_MAX = (1 << WEIGHT_W) - 1
PRICE_MAX = (1 << PRICE_W) - 1
OCC_MOD = 1 << OCC_W
CREDIT_MOD = 1 << CREDIT_W
AGE_MOD = 1 << AGE_W
SLOT_MOD = 1 << SLOT_W
PAIR_CELLS_MAX = 3
SLOT_CYCLES = 4

# Commit strobes the grants of tx slot t in cycle 4t - 1, so its two distances must agree
assert COMMIT_CYCLES == SLOT_CYCLES * COMMIT_TX_SLOT_AHEAD - SLOT_CYCLES, (
    f"COMMIT_CYCLES {COMMIT_CYCLES} and COMMIT_TX_SLOT_AHEAD {COMMIT_TX_SLOT_AHEAD} name different strobe cycles")
