"""APB4 master and the register map parsed from the register header sw/chx_regs.h."""

import re
from pathlib import Path

from cocotb.triggers import FallingEdge, ReadOnly

REGS_HEADER = Path(__file__).resolve().parents[2] / "sw" / "chx_regs.h"

_VALUE = re.compile(r"^#define\s+CHX_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$")
_PORT_BASE = re.compile(r"#define\s+CHX_PORT_BASE\(p\)\s+\((0x[0-9A-Fa-f]+)u\s*\+\s*(0x[0-9A-Fa-f]+)u\s*\*")

COUNTER_NAMES = (
    "CELLS_RX",
    "FORWARDED",
    "HEADER_ERRORS",
    "MISMATCHES",
    "UNEXPECTED",
    "EMPTY_SLOTS",
    "PAYLOAD_ERRORS",
    "FRAMING_ERRORS",
    "FENCED",
    "PCS_ERRORS",
    "PROTOCOL_ERRORS",
    "RECONCILES",
    "DROPPED_EDGES",
    "HEADER_LOSSES",
)
GLOBAL_COUNTERS = ("MATCHINGS", "CONVERGED", "PRICE_SATURATIONS")
# An accepted APPLY is staged at the next slot boundary and live from the one after it
APPLY_LIVE_SLOTS = 2
CYCLES_PER_SLOT = 4


def apply_live_cycle(access_cycle):
    """First cycle driven by the configuration of an APPLY whose first access cycle is `access_cycle`."""
    return CYCLES_PER_SLOT * (access_cycle // CYCLES_PER_SLOT + APPLY_LIVE_SLOTS)


class RegisterMap:
    """Every numeric ``#define CHX_<NAME>`` of the header, without the prefix, in ``values``.

    ``addr(name)`` gives a global register's address (``CHX_<NAME>_ADDR``); ``port_addr(name, p)``
    gives port p's register (``CHX_PORT_BASE(p) + CHX_<NAME>_OFFSET``). A name the header lacks
    raises KeyError, so a test that needs it fails."""

    def __init__(self, path=REGS_HEADER):
        text = Path(path).read_text()
        self.values = {}
        for line in text.splitlines():
            match = _VALUE.match(line.strip())
            if match:
                self.values[match.group(1)] = int(match.group(2), 0)
        base = _PORT_BASE.search(text)
        if base is None:
            raise KeyError(f"{path}: no CHX_PORT_BASE(p) definition")
        self.port_base = int(base.group(1), 16)
        self.port_stride = int(base.group(2), 16)

    def __getitem__(self, name):
        return self.values[name]

    def addr(self, name):
        """Address of global register `name`."""
        return self.values[f"{name}_ADDR"]

    def port_addr(self, name, port):
        """Address of register `name` of port `port`."""
        return self.port_base + self.port_stride * port + self.values[f"{name}_OFFSET"]

    def port_state_addr(self, port):
        """Address of the PORT_STATE register holding `port`."""
        return self.addr("PORT_STATE_0") + 4 * (port // 16)

    @staticmethod
    def port_state_shift(port):
        """Bit offset of `port`'s two state bits."""
        return 2 * (port % 16)


class ApbError(AssertionError):
    """A transfer ended with PSLVERR where none was expected, or none where one was."""


class ApbMaster:
    """APB4 master on the top's apb_* ports. Drives at falling edges; samples pready in the access cycle.

    ``read``/``write`` wait for pready up to `timeout_cycles` access cycles and fail beyond it. Each
    transfer returns (data, pslverr); ``expect_error`` makes PSLVERR required instead of forbidden.
    `cycle` returns the current cycle of the block; ``log`` keeps every transfer with its first access
    cycle, and an accepted APPLY changes the tracked live configuration from ``apply_live_cycle`` of it."""

    def __init__(self, dut, regs, cycle, timeout_cycles=64):
        self.dut = dut
        self.regs = regs
        self.cycle = cycle
        self.timeout_cycles = timeout_cycles
        self.log = []
        self.nports = len(dut.pcs_rx_valid)
        self.shadow = {}
        self._applies = []
        self._limits = (None, None)
        self.last_access_cycle = None
        self.reset_configuration()
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0

    async def transfer(self, addr, write, data=0, strb=0xF, aligned=False):
        """One APB4 transfer. With `aligned` the caller is at a falling edge and the setup phase starts now.

        Returns (read data, pslverr) and the number of access cycles it took."""
        dut = self.dut
        if not aligned:
            await FallingEdge(dut.clk)
        dut.apb_paddr.value = addr
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = strb if write else 0
        dut.apb_pprot.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1
        first_access = None
        for access_cycle in range(1, self.timeout_cycles + 1):
            await ReadOnly()
            if first_access is None:
                first_access = self.cycle()
            if int(dut.apb_pready.value):
                read_data = int(dut.apb_prdata.value)
                slverr = int(dut.apb_pslverr.value)
                break
            await FallingEdge(dut.clk)
        else:
            raise ApbError(f"APB {'write' if write else 'read'} {addr:#06x}: no pready in {self.timeout_cycles} cycles")
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        self.log.append((addr, write, data, read_data, slverr, access_cycle, first_access))
        self.last_access_cycle = first_access
        if write and not slverr:
            self._track_write(addr, data, strb, first_access)
        return read_data, slverr

    # Live configuration, as far as the cover points need it

    def reset_configuration(self):
        """Return the tracked shadows and live values of EPSILON and CREDIT_LIMIT to their reset values."""
        regs = self.regs
        self.shadow = {regs.addr("EPSILON"): regs["EPSILON_RESET"]}
        for port in range(self.nports):
            self.shadow[regs.port_addr("CREDIT_LIMIT", port)] = regs["CREDIT_LIMIT_RESET"]
        self._applies = [(0, dict(self.shadow))]
        self._limits = (None, None)

    def _track_write(self, addr, data, strb, access_cycle):
        if addr in self.shadow:
            mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
            self.shadow[addr] = (self.shadow[addr] & ~mask | data & mask) & 0xFFFFFFFF
        elif addr == self.regs.addr("APPLY") and data & self.regs["APPLY_GO_MASK"] and strb & 1:
            self._applies.append((apply_live_cycle(access_cycle), dict(self.shadow)))

    def live_at(self, cycle=None):
        """Tracked live values of `cycle` (default the current cycle)."""
        cycle = self.cycle() if cycle is None else cycle
        values = self._applies[0][1]
        for first, applied in self._applies:
            if cycle is not None and first <= cycle:
                values = applied
        return values

    def epsilon_constant_mode(self, cycle=None):
        """True when the EPSILON live in `cycle` (default the current cycle) selects constant mode."""
        return bool(self.live_at(cycle)[self.regs.addr("EPSILON")] & self.regs["EPSILON_CONSTANT_MODE_MASK"])

    def credit_limits(self):
        """Live credit limits {output: (class 0, class 1)}."""
        live = self.live_at()
        if self._limits[0] is not live:
            regs = self.regs
            limits = {}
            for port in range(self.nports):
                value = live[regs.port_addr("CREDIT_LIMIT", port)]
                class1 = value >> regs["CREDIT_LIMIT_CLASS1_SHIFT"] & 0xFFFF
                limits[port] = (value & regs["CREDIT_LIMIT_CLASS0_MASK"], class1)
            self._limits = (live, limits)
        return self._limits[1]

    async def read(self, addr, expect_error=False, aligned=False):
        """Read `addr`; fail on an unexpected PSLVERR (or a missing expected one)."""
        data, slverr = await self.transfer(addr, False, aligned=aligned)
        if bool(slverr) != expect_error:
            raise ApbError(f"APB read {addr:#06x}: pslverr {slverr}, expected {int(expect_error)}")
        return data

    async def write(self, addr, data, expect_error=False, strb=0xF, aligned=False):
        """Write `data` to `addr`; fail on an unexpected PSLVERR (or a missing expected one)."""
        _, slverr = await self.transfer(addr, True, data, strb, aligned=aligned)
        if bool(slverr) != expect_error:
            raise ApbError(f"APB write {addr:#06x} data {data:#010x}: pslverr {slverr}, expected {int(expect_error)}")

    async def read_reg(self, name, port=None, **kwargs):
        """Read a register by header name, per port when `port` is given."""
        addr = self.regs.addr(name) if port is None else self.regs.port_addr(name, port)
        return await self.read(addr, **kwargs)

    async def write_reg(self, name, data, port=None, **kwargs):
        """Write a register by header name, per port when `port` is given."""
        addr = self.regs.addr(name) if port is None else self.regs.port_addr(name, port)
        await self.write(addr, data, **kwargs)
