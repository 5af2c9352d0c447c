"""Top-level register field and counter access tests."""

import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb import crc
from tb.apb import COUNTER_NAMES, GLOBAL_COUNTERS, apply_live_cycle
from tb.env import Env, diagonal_rates, uniform_rates
from tb.pcs import FRAMING_GAP, HEADER_BIT, PCS_HEADER, PCS_PAYLOAD
from tb.top_run import cases, run_top

# Writable bits of each register, from the field table of the register description
FIELD_MASKS = {
    "LOOP_LATENCY": 0x0000007F,
    "EPSILON": 0x1FFF00F1,
    "WEIGHT": 0x1FFF000F,
    "AGE_THRESHOLD": 0x00000FFF,
    "VOQ_LIMIT": 0x00000FFF,
    "WINDOW": 0x07FF07FF,
    "FENCE_CTRL": 0x00000001,
    "IRQ_ENABLE": 0x0000000F,
}
RESET_VALUES = {
    "LOOP_LATENCY": 0x00000008,
    "EPSILON": 0x00010080,
    "WEIGHT": 0x04000001,
    "AGE_THRESHOLD": 0x00000100,
    "VOQ_LIMIT": 0x00000FFF,
    "WINDOW": 0x00080040,
    "FENCE_CTRL": 0x00000000,
    "IRQ_ENABLE": 0x00000000,
    "ADMIN_ENABLE": 0x00000000,
}
CREDIT_LIMIT_MASK = 0xFFFFFFFF
CREDIT_LIMIT_RESET = 0x00400040
VERSION_MAJOR = 1
VERSION_MINOR = 0
PATTERNS = (0xFFFFFFFF, 0x00000000, 0xA5C35A3C, 0x5A3CA5C3)
IRQ_STATE_CHANGE = 1 << 0
IRQ_COUNTER_SATURATION = 1 << 3
COUNTER_MAX = 0xFFFFFFFF
ACCESS_CYCLES = 2
APPLY_WAIT_SLOTS = 60
PPROT_ALL = 0b111

# Counters that move with no traffic: idle cells are delineated, and a matching is committed, every slot
LIVE_PORT_COUNTERS = ("CELLS_RX", "DROPPED_EDGES")
LIVE_GLOBAL_COUNTERS = ("MATCHINGS", "CONVERGED")
FAULT_KINDS = (HEADER_BIT, PCS_HEADER, PCS_PAYLOAD, FRAMING_GAP)
FAULT_SPACING_SLOTS = 40
TRAFFIC_SLOTS = {8: 400, 32: 160}
UNSOLICITED_SPACING_SLOTS = 13
# Counters that the traffic and faults below must have moved before the clear, so the clear is seen
MOVED_BEFORE_CLEAR = ("CELLS_RX", "FORWARDED", "HEADER_ERRORS", "PCS_ERRORS", "FRAMING_ERRORS", "UNEXPECTED")

COUNT_WARMUP_SLOTS = 40
# Phases of the clearing write's and the read's first access cycles, one pair a round; trace_valid is at phase 3
COUNT_ROUNDS = ((3, 0), (0, 1), (1, 2), (2, 3))
TRACE_LOAD = 0.95
DROP_LOAD = 0.5
TRACE_SLOTS = {8: 600, 32: 200}
DROP_ROUND_SLOTS = {8: 100, 32: 30}


async def start_env(dut, watchdog_slots, **kwargs):
    env = Env(dut, seed=int(os.environ.get("CHX_TEST_SEED", "1")), **kwargs)
    env.set_watchdog(4 * watchdog_slots)
    await env.start()
    return env


def check_wait_states(env):
    """Every transfer so far took exactly one wait state (pready high in the second access cycle)."""
    slow = [entry for entry in env.apb.log if entry[5] != ACCESS_CYCLES]
    if slow:
        addr, write, _, _, _, cycles = slow[0][:6]
        env.fail(f"APB {'write' if write else 'read'} {addr:#06x} took {cycles} access cycles, expected {ACCESS_CYCLES}")


async def check_field(env, name, mask, reset, port=None):
    """Write patterns and single bytes to a read-write register and read back only its listed bits."""
    apb = env.apb
    where = name if port is None else f"{name} of port {port}"

    # Write whole words
    for pattern in PATTERNS:
        await apb.write_reg(name, pattern, port=port)
        value = await apb.read_reg(name, port=port)
        if value != pattern & mask:
            env.fail(f"slot {env.slot}: {where} reads {value:#010x} after writing {pattern:#010x}, expected {pattern & mask:#010x}")

    # Write one byte at a time
    await apb.write_reg(name, 0, port=port)
    expected = 0
    for byte in range(4):
        await apb.write_reg(name, 0xFFFFFFFF, port=port, strb=1 << byte)
        expected |= 0xFF << (8 * byte) & mask
        value = await apb.read_reg(name, port=port)
        if value != expected:
            env.fail(f"slot {env.slot}: {where} reads {value:#010x} after a write of byte {byte}, expected {expected:#010x}")

    # Restore the reset value
    await apb.write_reg(name, reset, port=port)


async def read_states(env):
    """Fence state of every port from PORT_STATE_0 and PORT_STATE_1, and the raw words."""
    words = [await env.apb.read_reg("PORT_STATE_0"), await env.apb.read_reg("PORT_STATE_1")]
    states = [words[port // 16] >> (2 * (port % 16)) & 3 for port in range(env.nports)]
    return states, words


def check_unused_state_bits(env, words):
    """Ports at or above NPORTS read as 0 in PORT_STATE_0 and PORT_STATE_1."""
    used = (1 << (2 * env.nports)) - 1
    if words[0] & ~used & 0xFFFFFFFF or words[1] & ~(used >> 32):
        env.fail(f"slot {env.slot}: PORT_STATE words {words[0]:#010x} {words[1]:#010x} set bits above port {env.nports - 1}")


async def transfer_with_pprot(env, addr, write, data=0):
    """One APB transfer with every apb_pprot bit set; returns (read data, pslverr)."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.apb_paddr.value = addr
    dut.apb_pwrite.value = int(write)
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF if write else 0
    dut.apb_pprot.value = PPROT_ALL
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(env.apb.timeout_cycles):
        await ReadOnly()
        if int(dut.apb_pready.value):
            result = int(dut.apb_prdata.value), int(dut.apb_pslverr.value)
            break
        await FallingEdge(dut.clk)
    else:
        env.fail(f"APB access to {addr:#06x} with apb_pprot {PPROT_ALL:#b} got no pready")
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pprot.value = 0
    return result


@cocotb.test()
async def register_fields(dut):
    """Every read-write register, CREDIT_LIMIT of every port included, keeps exactly its listed bits
    through whole-word and single-byte writes, and VERSION reads release 1.0. Shadow writes of
    ADMIN_ENABLE and LOOP_LATENCY change no port state. APPLY reads zero and does nothing when bit 0 or
    apb_pstrb[0] is clear. An APPLY with both set brings the enabled ports up, every port entering RESYNC
    at the second slot boundary after the APPLY access, and PORT_STATE_0 and
    PORT_STATE_1 then show every port UP and nothing above the last port. IRQ_STATUS clears only the
    bytes whose strobe is set. apb_pprot is ignored, and every transfer takes exactly one wait state."""
    env = await start_env(dut, 4000)
    apb = env.apb
    everyone = (1 << env.nports) - 1

    # Check the release number
    version = await apb.read_reg("VERSION")
    if (version >> 8 & 0xFF, version & 0xFF, version >> 16) != (VERSION_MAJOR, VERSION_MINOR, 0):
        env.fail(f"slot {env.slot}: VERSION {version:#010x}, expected major {VERSION_MAJOR} minor {VERSION_MINOR}")

    # Walk the global read-write registers
    for name, mask in FIELD_MASKS.items():
        env.log.info(f"slot {env.slot}: fields of {name}")
        await check_field(env, name, mask, RESET_VALUES[name])
    await check_field(env, "ADMIN_ENABLE", everyone, RESET_VALUES["ADMIN_ENABLE"])

    # Walk the credit limits of every port
    for port in range(env.nports):
        await check_field(env, "CREDIT_LIMIT", CREDIT_LIMIT_MASK, CREDIT_LIMIT_RESET, port=port)
    env.log.info(f"slot {env.slot}: fields of CREDIT_LIMIT on {env.nports} ports")

    # Write shadows for a bring-up, then applies that must not copy them
    await apb.write_reg("LOOP_LATENCY", env.latency)
    await apb.write_reg("ADMIN_ENABLE", everyone)
    await apb.write_reg("APPLY", 0xFFFFFFFE)
    await apb.write_reg("APPLY", 0xFFFFFFFF, strb=0b1110)
    value = await apb.read_reg("APPLY")
    if value:
        env.fail(f"slot {env.slot}: APPLY reads {value:#010x}, expected 0")
    await env.wait_slots(APPLY_WAIT_SLOTS)
    states, words = await read_states(env)
    if any(states) or any(card.fence_state != crc.FENCE_DOWN for card in env.cards):
        env.fail(f"slot {env.slot}: a port left DOWN without an apply that had bit 0 and apb_pstrb[0] set: {states}")
    check_unused_state_bits(env, words)
    check_wait_states(env)

    # Apply with go and strobe set
    env.log.info(f"slot {env.slot}: apply the admin enable")
    await apb.write_reg("APPLY", 1, strb=0b0001)
    access = apb.last_access_cycle
    live_slot = apply_live_cycle(access) // 4
    await env.wait_slots(APPLY_WAIT_SLOTS)
    while any(card.fence_state != crc.FENCE_UP for card in env.cards):
        if env.slot > 4 * APPLY_WAIT_SLOTS + 400:
            env.fail(f"slot {env.slot}: ports not UP after the apply: {[card.fence_state for card in env.cards]}")
        await env.wait_slots(1)
    states, words = await read_states(env)
    if states != [crc.FENCE_UP] * env.nports:
        env.fail(f"slot {env.slot}: PORT_STATE shows {states} with every downlink header UP")
    check_unused_state_bits(env, words)

    # Check that the enable took effect at the second slot boundary after the APPLY access
    entered = {
        card.port: next((slot for slot, state in card.fence_history if state == crc.FENCE_RESYNC), None) for card in env.cards
    }
    env.log.info(f"slot {env.slot}: APPLY access in cycle {access}, RESYNC from tx slots {entered}")
    late = {port: slot for port, slot in entered.items() if slot != live_slot}
    if late:
        env.fail(f"APPLY access in cycle {access}: RESYNC from tx slots {late}, expected {live_slot}")

    # Clear IRQ_STATUS byte by byte
    status = await apb.read_reg("IRQ_STATUS")
    if status != IRQ_STATE_CHANGE:
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} after bring-up, expected {IRQ_STATE_CHANGE:#x}")
    await apb.write_reg("IRQ_STATUS", 0xFFFFFFFF, strb=0b1110)
    status = await apb.read_reg("IRQ_STATUS")
    if status != IRQ_STATE_CHANGE:
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} after a write-one with apb_pstrb[0] clear, expected {IRQ_STATE_CHANGE:#x}")
    await apb.write_reg("IRQ_STATUS", 0)
    await apb.write_reg("IRQ_STATUS", IRQ_STATE_CHANGE, strb=0b0001)
    status = await apb.read_reg("IRQ_STATUS")
    if status:
        env.fail(f"slot {env.slot}: IRQ_STATUS {status:#x} after a write-one of bit 0, expected 0")

    # Access with apb_pprot set
    _, slverr = await transfer_with_pprot(env, env.regs.addr("AGE_THRESHOLD"), True, 0x0ABC)
    value, read_error = await transfer_with_pprot(env, env.regs.addr("AGE_THRESHOLD"), False)
    if (slverr, read_error, value) != (0, 0, 0x0ABC):
        env.fail(f"slot {env.slot}: apb_pprot {PPROT_ALL:#b} gave pslverr {slverr}, {read_error} and AGE_THRESHOLD {value:#x}, expected 0, 0 and 0xabc")
    check_wait_states(env)


@cocotb.test()
async def counters_clear_each(dut):
    """Traffic, header, PCS and framing faults and data cells sent without a grant move the counters.
    Once the fabric is drained, a write with every strobe clear and zero data clears each per-port
    counter of every port and each global counter. A counter that moves with no traffic (CELLS_RX,
    DROPPED_EDGES, MATCHINGS, CONVERGED) may count again at most once a slot from the clear on, and
    every other counter reads zero."""
    env = await start_env(dut, 8000)
    await env.bring_up()
    slots = TRAFFIC_SLOTS[env.nports]
    first = env.slot + 4
    env.set_load(uniform_rates(env.nports, 0.3), first, first + slots)

    # Schedule faults and data cells without a grant
    for port, pcs in enumerate(env.pcs):
        for index, kind in enumerate(FAULT_KINDS):
            pcs.schedule(first + 10 + port % 4 + FAULT_SPACING_SLOTS * index, kind)
        card = env.cards[port]
        card.unsolicited[first + slots + 20 + port % 4 + UNSOLICITED_SPACING_SLOTS] = ((port + 1) % env.nports, 0)
    await env.wait_slot(first + slots + 40)
    await env.drain()
    env.log.info(f"slot {env.slot}: traffic drained, clearing every counter")

    # Clear and read every counter of every port
    wrong = []
    moved = set()
    for port in range(env.nports):
        for name in COUNTER_NAMES:
            before = await env.apb.read_reg(name, port=port)
            if before:
                moved.add(name)
            await env.apb.write_reg(name, 0, port=port, strb=0)
            cleared_slot = env.slot
            after = await env.apb.read_reg(name, port=port)
            bound = env.slot - cleared_slot + 1 if name in LIVE_PORT_COUNTERS else 0
            if after > bound:
                wrong.append(f"port {port} {name}: {before} before the clear, {after} after, at most {bound} expected")
    for name in GLOBAL_COUNTERS:
        before = await env.apb.read_reg(name)
        if before:
            moved.add(name)
        await env.apb.write_reg(name, 0, strb=0)
        cleared_slot = env.slot
        after = await env.apb.read_reg(name)
        bound = env.slot - cleared_slot + 1 if name in LIVE_GLOBAL_COUNTERS else 0
        if after > bound:
            wrong.append(f"{name}: {before} before the clear, {after} after, at most {bound} expected")
    env.log.info(f"slot {env.slot}: counters that had moved before the clear: {sorted(moved)}")
    missing = [name for name in MOVED_BEFORE_CLEAR + LIVE_GLOBAL_COUNTERS if name not in moved]
    if missing:
        wrong.append(f"counters {missing} never moved, so their clear was not seen")
    if wrong:
        env.fail(f"slot {env.slot}: {'; '.join(wrong)}")


async def wait_cycle(env, cycle):
    """Return at the falling edge of `cycle`, where a transfer with `aligned` starts its setup phase."""
    while env.cycle < cycle:
        await ClockCycles(env.dut.clk, cycle - env.cycle, rising=False)
    if env.cycle != cycle:
        env.fail(f"cycle {env.cycle}: too late for an APB setup phase in cycle {cycle}")


async def access_at(env, first_access, name, write=False, port=None):
    """Clear (`write`) or read register `name`, of `port` if given, with the first access cycle at `first_access`."""
    await wait_cycle(env, first_access - 1)
    value = None
    if write:
        await env.apb.write_reg(name, 0, port=port, aligned=True)
    else:
        value = await env.apb.read_reg(name, port=port, aligned=True)
    if env.apb.last_access_cycle != first_access:
        env.fail(f"{name}: APB first access cycle {env.apb.last_access_cycle}, planned {first_access}")
    return value


def counted_records(env, cleared, read, converged_only):
    """Trace records a counter holds when its clearing write's first access cycle is `cleared` and a read's
    is `read`: a matching counts at the end of its trace_valid cycle, an event in the clearing cycle counts
    after the clear, and a read returns the value of its setup cycle, read - 1."""
    return [
        record for record in env.trace
        if cleared <= record.cycle <= read - 2 and (record.converged or not converged_only)
    ]


@cocotb.test()
async def matching_counters_follow_trace(dut):
    """MATCHINGS and CONVERGED, cleared and read back in rounds under the diagonal pattern at load 0.95,
    hold exactly the matchings on the trace ports, and those with trace_converged set, from the first
    access cycle of the clearing write through the cycle before the read's setup cycle. Across the rounds
    the clear falls at each phase, a matching on trace_valid in the clearing cycle itself, and in the cycle
    before it, and the read's setup cycle on a trace_valid cycle and on the cycle after one."""
    env = await start_env(dut, 8000, latency=3)
    await env.bring_up()
    slots = TRACE_SLOTS[env.nports]
    first = env.slot + 2
    env.set_load(diagonal_rates(env.nports, TRACE_LOAD), first, first + slots)
    await env.wait_slot(first + COUNT_WARMUP_SLOTS)
    round_slots = (slots - 2 * COUNT_WARMUP_SLOTS) // len(COUNT_ROUNDS)
    wrong = []
    boundaries = {"in the clearing cycle": 0, "before the clearing cycle": 0, "in the setup cycle": 0, "before the setup cycle": 0}
    unconverged = 0
    for clear_phase, read_phase in COUNT_ROUNDS:
        base = 4 * (env.slot + 2)

        # Clear both counters a slot apart at the clear phase
        cleared = {"MATCHINGS": base + clear_phase, "CONVERGED": base + 4 + clear_phase}
        for name, cycle in cleared.items():
            await access_at(env, cycle, name, write=True)

        # Read both after the round at the read phase
        end = 4 * (env.slot + round_slots)
        reads = {"MATCHINGS": end + read_phase, "CONVERGED": end + 4 + read_phase}
        values = {name: await access_at(env, cycle, name) for name, cycle in reads.items()}

        # Compare each count with the trace
        traced = {record.cycle for record in env.trace}
        for name, converged_only in (("MATCHINGS", False), ("CONVERGED", True)):
            expected = len(counted_records(env, cleared[name], reads[name], converged_only))
            env.log.info(
                f"slot {env.slot}: {name} cleared in cycle {cleared[name]}, read in {reads[name]}: "
                f"{values[name]}, trace {expected}"
            )
            if values[name] != expected:
                wrong.append(
                    f"{name} cleared with first access cycle {cleared[name]} and read with first access cycle "
                    f"{reads[name]}: {values[name]}, trace shows {expected}"
                )
            boundaries["in the clearing cycle"] += cleared[name] in traced
            boundaries["before the clearing cycle"] += cleared[name] - 1 in traced
            boundaries["in the setup cycle"] += reads[name] - 1 in traced
            boundaries["before the setup cycle"] += reads[name] - 2 in traced
        unconverged += len(counted_records(env, cleared["MATCHINGS"], reads["MATCHINGS"], False)) - len(
            counted_records(env, cleared["MATCHINGS"], reads["MATCHINGS"], True)
        )

    env.log.info(f"slot {env.slot}: trace records at the window edges {boundaries}, {unconverged} unconverged")
    missing = [where for where, count in boundaries.items() if not count]
    if missing:
        wrong.append(f"no trace record fell {', '.join(missing)}, so those edges of the window were not checked")
    if not unconverged:
        wrong.append("no unconverged matching in the windows, so CONVERGED was not told apart from MATCHINGS")
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting()
    if wrong:
        env.fail(f"slot {env.slot}: {'; '.join(wrong)}")


def deposit_global_counter(env, name, value):
    """Load global counter `name` through the csr counter flops, packed 32 bits a counter in register map order."""
    handle = env.dut.u_top.u_csr.u_counters.global_counter_q
    offset = 32 * GLOBAL_COUNTERS.index(name)
    handle.value = int(handle.value) & ~(COUNTER_MAX << offset) | value << offset


@cocotb.test()
async def counter_saturation_at_top(dut):
    """MATCHINGS is loaded with 0xFFFFFFFE in the first cycle of a slot k, so the matching on trace_valid in
    cycle c = 4k + 3 takes it to 0xFFFFFFFF, and counter_saturation is set at the end of cycle c + 1. In
    separate rounds: a read of IRQ_STATUS with setup cycle c + 1 returns the bit clear and one with setup
    cycle c + 2 returns it set; a read of MATCHINGS with setup cycle c + 1 returns 0xFFFFFFFF; a write of 1
    to the bit in cycle c + 1 leaves it set and one in cycle c + 2 clears it; irq, with the bit enabled,
    rises in cycle c + 2. MATCHINGS then holds 0xFFFFFFFF over later matchings until a write clears it."""
    env = await start_env(dut, 4000)
    problems = []
    levels = {}
    cocotb.start_soon(sample_irq(env, levels))
    await env.bring_up()
    await env.apb.write_reg("IRQ_ENABLE", IRQ_COUNTER_SATURATION)
    irq_addr = env.regs.addr("IRQ_STATUS")
    rounds = (
        ("IRQ_STATUS read with setup cycle c + 1", "IRQ_STATUS", False, 2, 0),
        ("IRQ_STATUS read with setup cycle c + 2", "IRQ_STATUS", False, 3, IRQ_COUNTER_SATURATION),
        ("MATCHINGS read with setup cycle c + 1", "MATCHINGS", False, 2, COUNTER_MAX),
        ("IRQ_STATUS cleared in cycle c + 1", "IRQ_STATUS", True, 1, IRQ_COUNTER_SATURATION),
        ("IRQ_STATUS cleared in cycle c + 2", "IRQ_STATUS", True, 2, 0),
    )
    for what, register, write, after, expected in rounds:
        await env.apb.write_reg("IRQ_STATUS", 0xF)
        slot = env.slot + 4
        counted = 4 * slot + 3
        await wait_cycle(env, 4 * slot)
        deposit_global_counter(env, "MATCHINGS", COUNTER_MAX - 1)
        if write:
            await wait_cycle(env, counted + after - 1)
            await env.apb.write_reg(register, IRQ_COUNTER_SATURATION, aligned=True)
            value = await env.apb.read_reg(register) & IRQ_COUNTER_SATURATION
        else:
            value = await access_at(env, counted + after, register)
            if register == "IRQ_STATUS":
                value &= IRQ_COUNTER_SATURATION
        traced = any(record.cycle == counted for record in env.trace)
        rose = [cycle for cycle in range(counted - 2, counted + 4) if levels.get(cycle)][:1]
        env.log.info(f"MATCHINGS saturated at the end of cycle {counted}: {what}: {value:#x}, expected {expected:#x}, irq from {rose}")
        if value != expected or not traced:
            problems.append(f"MATCHINGS saturated at the end of cycle {counted} (traced {traced}): {what}: {value:#x}, expected {expected:#x}")
        if not write and rose != [counted + 2]:
            problems.append(f"MATCHINGS saturated at the end of cycle {counted}: irq high from cycle {rose}, expected {counted + 2}")

    # Hold at the top of the range, then clear and count again
    await env.wait_slots(4)
    held = await env.apb.read_reg("MATCHINGS")
    await env.apb.write_reg("MATCHINGS", 0)
    cleared = env.apb.last_access_cycle
    await env.wait_slots(4)
    value = await env.apb.read_reg("MATCHINGS")
    expected = len(counted_records(env, cleared, env.apb.last_access_cycle, False))
    env.log.info(f"MATCHINGS {held:#x} after more matchings, {value} after a clear, trace {expected}")
    if held != COUNTER_MAX or value != expected:
        problems.append(f"MATCHINGS {held:#x} after more matchings, expected {COUNTER_MAX:#x}; {value} after a clear, expected {expected}")
    if problems:
        env.fail(f"slot {env.slot}: {'; '.join(problems)}")


async def sample_irq(env, levels):
    """Keep the irq pin of every cycle in `levels`."""
    while True:
        await FallingEdge(env.dut.clk)
        await ReadOnly()
        if env.cycle is not None:
            levels[env.cycle] = int(env.dut.irq.value)


def dropped_edge(record, port):
    """True when `port` held an output in the traced pre-fill matching and was not granted that output."""
    return port in record.match and record.grants.get(port, (None, None))[0] != record.match[port]


@cocotb.test()
async def dropped_edges_follow_trace(dut):
    """DROPPED_EDGES of each input, cleared and read back in rounds under uniform load 0.5, counts exactly
    the traced matchings in which the input held an output in the pre-fill matching and was not granted
    that output, from the first access cycle of the clearing write through the cycle before the read's
    setup cycle. Commit drops an edge only when no class of it is eligible, and the fill cannot grant that
    pair either, so the trace shows every dropped edge. The clears and reads take the phases of the
    matching counter rounds."""
    env = await start_env(dut, 8000, latency=3)
    await env.bring_up()
    round_slots = DROP_ROUND_SLOTS[env.nports]
    slots = 2 * COUNT_WARMUP_SLOTS + len(COUNT_ROUNDS) * (round_slots + 2 * env.nports + 4)
    first = env.slot + 2
    env.set_load(uniform_rates(env.nports, DROP_LOAD), first, first + slots)
    await env.wait_slot(first + COUNT_WARMUP_SLOTS)
    wrong = []
    total = 0
    boundaries = {"in the clearing cycle": 0, "before the clearing cycle": 0, "in the setup cycle": 0, "before the setup cycle": 0}
    for clear_phase, read_phase in COUNT_ROUNDS:
        base = 4 * (env.slot + 2)

        # Clear every input's count, one port a slot, at the clear phase
        cleared = {port: base + 4 * port + clear_phase for port in range(env.nports)}
        for port, cycle in cleared.items():
            await access_at(env, cycle, "DROPPED_EDGES", write=True, port=port)

        # Read every count after the round at the read phase
        end = 4 * (env.slot + round_slots)
        reads = {port: end + 4 * port + read_phase for port in range(env.nports)}
        values = {port: await access_at(env, cycle, "DROPPED_EDGES", port=port) for port, cycle in reads.items()}

        # Compare each count with the trace
        by_cycle = {record.cycle: record for record in env.trace}
        for port in range(env.nports):
            expected = sum(
                1 for record in env.trace if cleared[port] <= record.cycle <= reads[port] - 2 and dropped_edge(record, port)
            )
            total += values[port]
            if values[port] != expected:
                wrong.append(
                    f"input {port}: DROPPED_EDGES cleared with first access cycle {cleared[port]} and read with first "
                    f"access cycle {reads[port]}: {values[port]}, trace shows {expected}"
                )
            for where, cycle in (
                ("in the clearing cycle", cleared[port]),
                ("before the clearing cycle", cleared[port] - 1),
                ("in the setup cycle", reads[port] - 1),
                ("before the setup cycle", reads[port] - 2),
            ):
                boundaries[where] += cycle in by_cycle and dropped_edge(by_cycle[cycle], port)
        env.log.info(f"slot {env.slot}: round with clear phase {clear_phase} and read phase {read_phase}: counts {values}")

    env.log.info(f"slot {env.slot}: {total} dropped edges over {env.nports} inputs, at the window edges {boundaries}")
    missing = [where for where, count in boundaries.items() if not count]
    if missing:
        wrong.append(f"no dropped edge fell {', '.join(missing)}, so those edges of the window were not checked")
    env.stop_load(env.slot)
    await env.drain()
    await env.check_accounting()
    if wrong:
        env.fail(f"slot {env.slot}: {'; '.join(wrong)}")


@pytest.mark.parametrize(
    ("nports", "testcase"),
    cases(
        [
            "register_fields",
            "counters_clear_each",
            "matching_counters_follow_trace",
            "dropped_edges_follow_trace",
            "counter_saturation_at_top",
        ],
        {(32, "counter_saturation_at_top")},
    ),
)
def test_top_register_access(nports, testcase):
    run_top(__file__, nports, testcase)
