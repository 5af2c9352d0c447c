"""Register block reference model.

Every transfer takes one wait state, and a read returns the value of its setup cycle. An accepted apply
whose first access cycle is in slot s stages the shadows at the end of cycle 4s + 3, raises cfg_apply in
cycle 4s + 7, and the live configuration holds the new values from cycle 4s + 8.
"""

from dataclasses import dataclass, field

COUNTER_MAX = (1 << 32) - 1
L_MIN, L_MAX = 2, 64
# Cycles before an apply's access in which every port must read DOWN for a latency change
DOWN_SETTLE_CYCLES = 3
ID_MAGIC = 0x434858
# Release 1.0: major in bits 15:8, minor in bits 7:0
VERSION_WORD = 0x00000100

# Global register addresses
GLOBAL_REGISTERS = {
    "ID": 0x0000,
    "APPLY": 0x0004,
    "LOOP_LATENCY": 0x0008,
    "EPSILON": 0x000C,
    "WEIGHT": 0x0010,
    "AGE_THRESHOLD": 0x0014,
    "VOQ_LIMIT": 0x0018,
    "WINDOW": 0x001C,
    "FENCE_CTRL": 0x0020,
    "ADMIN_ENABLE": 0x0024,
    "IRQ_STATUS": 0x0028,
    "IRQ_ENABLE": 0x002C,
    "MATCHINGS": 0x0030,
    "CONVERGED": 0x0034,
    "PRICE_SATURATIONS": 0x0038,
    "PORT_STATE_0": 0x0040,
    "PORT_STATE_1": 0x0044,
    "VERSION": 0x004C,
}

# Per-port registers, at PORT_BASE + PORT_STRIDE * port plus the offset
PORT_BASE = 0x1000
PORT_STRIDE = 0x100
PORT_COUNTER_FIRST = 0x40
PORT_COUNTERS = ("CELLS_RX", "FORWARDED", "HEADER_ERRORS", "MISMATCHES", "UNEXPECTED", "EMPTY_SLOTS",
                 "PAYLOAD_ERRORS", "FRAMING_ERRORS", "FENCED", "PCS_ERRORS", "PROTOCOL_ERRORS", "RECONCILES",
                 "DROPPED_EDGES", "HEADER_LOSSES")
PORT_REGISTERS = {"CREDIT_LIMIT": 0x00}
PORT_REGISTERS.update({name: PORT_COUNTER_FIRST + 4 * index for index, name in enumerate(PORT_COUNTERS)})

GLOBAL_COUNTERS = ("MATCHINGS", "CONVERGED", "PRICE_SATURATIONS")
SHADOW_REGS = ("LOOP_LATENCY", "EPSILON", "WEIGHT", "AGE_THRESHOLD", "VOQ_LIMIT", "WINDOW", "FENCE_CTRL")
READ_ONLY_REGS = ("ID", "VERSION", "PORT_STATE_0", "PORT_STATE_1")
IRQ_STATE_CHANGE, IRQ_DEGRADED, IRQ_PROTOCOL_ERROR, IRQ_COUNTER_SATURATION = 1, 2, 4, 8
IRQ_MASK = 0xF

# Writable bits of each shadow word
SHADOW_MASKS = {
    "LOOP_LATENCY": 0x0000007F,
    "EPSILON": 0x1FFF00F1,
    "WEIGHT": 0x1FFF000F,
    "AGE_THRESHOLD": 0x00000FFF,
    "VOQ_LIMIT": 0x00000FFF,
    "WINDOW": 0x07FF07FF,
    "FENCE_CTRL": 0x00000001,
}
SHADOW_RESET = {
    "LOOP_LATENCY": 8,
    "EPSILON": (1 << 16) | (8 << 4),
    "WEIGHT": (1024 << 16) | 1,
    "AGE_THRESHOLD": 256,
    "VOQ_LIMIT": 4095,
    "WINDOW": (8 << 16) | 64,
    "FENCE_CTRL": 0,
}
CREDIT_LIMIT_RESET = (64 << 16) | 64

# Live configuration fields of cfg_t, most significant first: (name, width, register, low bit in it)
CFG_FIELDS = (
    ("loop_latency", 7, "LOOP_LATENCY", 0),
    ("eps_constant_mode", 1, "EPSILON", 0),
    ("eps_shift", 4, "EPSILON", 4),
    ("eps_const", 13, "EPSILON", 16),
    ("hi_shift", 4, "WEIGHT", 0),
    ("age_threshold", 12, "AGE_THRESHOLD", 0),
    ("boost_add", 13, "WEIGHT", 16),
    ("voq_limit", 12, "VOQ_LIMIT", 0),
    ("degrade_threshold", 11, "WINDOW", 0),
    ("clear_threshold", 11, "WINDOW", 16),
    ("fence_on_degrade", 1, "FENCE_CTRL", 0),
)

# Counter of each event bit, most significant bit first: rx_events_t, slot_events_t and track_events_t
RX_EVENT_COUNTERS = ("CELLS_RX", "HEADER_ERRORS", "FRAMING_ERRORS", "PAYLOAD_ERRORS", "PCS_ERRORS")
SLOT_EVENT_COUNTERS = ("FORWARDED", "EMPTY_SLOTS", "MISMATCHES", "HEADER_LOSSES", "UNEXPECTED", "FENCED")
TRACK_EVENT_COUNTERS = ("RECONCILES", "PROTOCOL_ERRORS", "PROTOCOL_ERRORS")


def global_addr(name):
    return GLOBAL_REGISTERS[name]


def port_addr(name, port):
    return PORT_BASE + PORT_STRIDE * port + PORT_REGISTERS[name]


def live_fields(registers):
    """cfg_t field values of a set of shadow or live register words."""
    return {name: (registers[reg] >> low) & ((1 << width) - 1) for name, width, reg, low in CFG_FIELDS}


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


@dataclass
class Inputs:
    """Inputs of one cycle other than the APB ones."""
    phase: int = 0
    none_in_flight: bool = True
    fence_state: list = field(default_factory=list)
    port_events: list = field(default_factory=list)  # per port, per PORT_COUNTERS index, count
    global_events: list = field(default_factory=lambda: [0, 0, 0])
    state_change: int = 0
    degraded: int = 0
    protocol_any: bool = False


@dataclass
class Apb:
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0


class CsrModel:
    """Expected outputs of chx_csr cycle by cycle; `expect` before `step` in every cycle."""

    def __init__(self, nports):
        self.nports = nports
        self.reset()

    def reset(self):
        self.shadow = dict(SHADOW_RESET)
        self.live = dict(SHADOW_RESET)
        self.admin_shadow = 0
        self.admin_live = 0
        self.credit_shadow = [CREDIT_LIMIT_RESET] * self.nports
        self.credit_live = [CREDIT_LIMIT_RESET] * self.nports
        self.port_counters = [[0] * len(PORT_COUNTERS) for _ in range(self.nports)]
        self.global_counters = [0] * len(GLOBAL_COUNTERS)
        self.irq_status = 0
        self.irq_enable = 0
        self.saturated_before = False
        self.staged = dict(SHADOW_RESET)
        self.admin_staged = 0
        self.credit_staged = [CREDIT_LIMIT_RESET] * self.nports
        self.staged_latency_change = False
        # Every port is DOWN in reset, so a latency change needs no wait after it
        self.down_run = DOWN_SETTLE_CYCLES
        self.staged_waiting = False
        self.apply = False
        self.apply_pending = False
        self.latency_apply = False
        self.pready = False
        self.pslverr = False
        self.prdata = 0
        self.setup_read = 0
        self.copies = 0

    def expect(self):
        return dict(pready=self.pready, pslverr=self.pslverr, prdata=self.prdata, live=dict(self.live),
                    admin=self.admin_live, credit=list(self.credit_live), staged=dict(self.staged),
                    apply=self.apply, latency_apply=self.latency_apply,
                    irq=bool(self.irq_status & self.irq_enable))

    def decode(self, addr):
        """(kind, name, port) of a byte address; kind is None for an unmapped address."""
        addr &= ~3
        for name, register in GLOBAL_REGISTERS.items():
            if addr == register:
                return ("global", name, None)
        if addr >= PORT_BASE:
            port, offset = divmod(addr - PORT_BASE, PORT_STRIDE)
            if port < self.nports:
                for name, register in PORT_REGISTERS.items():
                    if offset == register:
                        return ("port", name, port)
        return (None, None, None)

    def read_value(self, name, port, fence_state):
        if name == "ID":
            return (ID_MAGIC << 8) | self.nports
        if name == "VERSION":
            return VERSION_WORD
        if name == "APPLY":
            return 0
        if name in SHADOW_REGS:
            return self.shadow[name]
        if name == "ADMIN_ENABLE":
            return self.admin_shadow
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name in GLOBAL_COUNTERS:
            return self.global_counters[GLOBAL_COUNTERS.index(name)]
        if name in ("PORT_STATE_0", "PORT_STATE_1"):
            first = 0 if name == "PORT_STATE_0" else 16
            return sum(fence_state[p] << (2 * (p - first)) for p in range(first, min(first + 16, self.nports)))
        if name == "CREDIT_LIMIT":
            return self.credit_shadow[port]
        return self.port_counters[port][PORT_COUNTERS.index(name)]

    def apply_refused(self, inputs):
        latency = self.shadow["LOOP_LATENCY"]
        if not L_MIN <= latency <= L_MAX:
            return True
        all_down = all(state == 0 for state in inputs.fence_state)
        busy = not all_down or self.down_run < DOWN_SETTLE_CYCLES or not inputs.none_in_flight
        # An APPLY pending in the same slot carries the same shadows, so it is the reference
        accepted = latency if self.apply_pending else self.staged["LOOP_LATENCY"]
        return latency != accepted and busy

    def step(self, apb, inputs):
        """Apply the inputs of the current cycle and advance to the next."""
        if apb.psel and not apb.penable:
            kind, name, port = self.decode(apb.paddr)
            self.setup_read = self.read_value(name, port, inputs.fence_state) if kind is not None else 0
        access = apb.psel and apb.penable and not self.pready
        kind, name, port = self.decode(apb.paddr) if access else (None, None, None)
        error = False
        read_data = 0
        clear_port = None
        clear_global = None
        irq_clear = 0
        apply_accepted = False
        writes = []
        if access:
            if kind is None:
                error = True
            elif apb.pwrite and name in READ_ONLY_REGS:
                error = True
            elif apb.pwrite and name == "APPLY" and (apb.pstrb & 1) and (apb.pwdata & 1):
                error = self.apply_refused(inputs)
                apply_accepted = not error
            if not apb.pwrite and not error:
                read_data = self.setup_read
            if apb.pwrite and not error:
                mask = lane_mask(apb.pstrb)
                if name in PORT_COUNTERS:
                    clear_port = (port, PORT_COUNTERS.index(name))
                elif name in GLOBAL_COUNTERS:
                    clear_global = GLOBAL_COUNTERS.index(name)
                elif name == "IRQ_STATUS":
                    irq_clear = apb.pwdata & mask & IRQ_MASK
                else:
                    writes.append((name, port, mask))

        # Cycles of every port DOWN, for the next cycle's apply check
        if all(state == 0 for state in inputs.fence_state):
            self.down_run = min(DOWN_SETTLE_CYCLES, self.down_run + 1)
        else:
            self.down_run = 0

        # Counters
        saturated = False
        for p in range(self.nports):
            for index in range(len(PORT_COUNTERS)):
                old = self.port_counters[p][index]
                events = inputs.port_events[p][index]
                new = events if clear_port == (p, index) else min(COUNTER_MAX, old + events)
                saturated |= old != COUNTER_MAX and new == COUNTER_MAX
                self.port_counters[p][index] = new
        for index in range(len(GLOBAL_COUNTERS)):
            old = self.global_counters[index]
            events = inputs.global_events[index]
            new = events if clear_global == index else min(COUNTER_MAX, old + events)
            saturated |= old != COUNTER_MAX and new == COUNTER_MAX
            self.global_counters[index] = new

        # Interrupt status
        cause = 0
        cause |= IRQ_STATE_CHANGE if inputs.state_change else 0
        cause |= IRQ_DEGRADED if inputs.degraded else 0
        cause |= IRQ_PROTOCOL_ERROR if inputs.protocol_any else 0
        cause |= IRQ_COUNTER_SATURATION if self.saturated_before else 0
        self.saturated_before = saturated
        self.irq_status = (self.irq_status & ~irq_clear) | cause

        # Stage at the slot boundary from the shadows before this cycle's write, load the live set from the
        # staged set at the end of the phase-3 cycle of the next slot
        stage = (self.apply_pending or apply_accepted) and inputs.phase == 3
        copy = self.apply
        self.latency_apply = self.apply and self.staged_latency_change
        if self.apply:
            self.live = dict(self.staged)
            self.admin_live = self.admin_staged
            self.credit_live = list(self.credit_staged)
            self.copies += 1
        self.apply = self.staged_waiting and inputs.phase == 2
        if stage or copy:
            self.staged_waiting = stage
        if stage:
            self.staged_latency_change = self.shadow["LOOP_LATENCY"] != self.staged["LOOP_LATENCY"]
            self.staged = dict(self.shadow)
            self.admin_staged = self.admin_shadow
            self.credit_staged = list(self.credit_shadow)
            self.apply_pending = False
        elif apply_accepted:
            self.apply_pending = True

        # Register writes
        for name, wport, mask in writes:
            data = apb.pwdata
            if name in SHADOW_REGS:
                keep = self.shadow[name] & ~mask
                self.shadow[name] = (keep | (data & mask)) & SHADOW_MASKS[name]
            elif name == "ADMIN_ENABLE":
                ports = (1 << self.nports) - 1
                self.admin_shadow = ((self.admin_shadow & ~mask) | (data & mask)) & ports
            elif name == "IRQ_ENABLE":
                self.irq_enable = ((self.irq_enable & ~mask) | (data & mask)) & IRQ_MASK
            elif name == "CREDIT_LIMIT":
                self.credit_shadow[wport] = ((self.credit_shadow[wport] & ~mask) | (data & mask)) & 0xFFFFFFFF

        # Response
        self.pready = bool(access)
        self.pslverr = bool(access and error)
        self.prdata = read_data if access and not apb.pwrite and not error else 0
        return dict(access=access, error=error, copy=copy, stage=stage)
