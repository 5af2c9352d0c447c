"""Register map agreement between doc/registers.rst, sw/chx_regs.h, rtl/csr (chx_csr.sv and its package) and the csr
model in dv/model."""

import re
from pathlib import Path

import pytest

from model.csr_model import (CFG_FIELDS, CREDIT_LIMIT_RESET, GLOBAL_REGISTERS, PORT_COUNTERS, PORT_REGISTERS,
                             SHADOW_MASKS, SHADOW_RESET, VERSION_WORD, live_fields)
from tb import apb, packing

REPO = Path(__file__).resolve().parents[3]
REGISTERS_DOC = REPO / "doc" / "registers.rst"
REGS_HEADER = REPO / "sw" / "chx_regs.h"
CSR_RTL = REPO / "rtl" / "csr" / "chx_csr.sv"
CSR_PKG = REPO / "rtl" / "csr" / "chx_csr_pkg.sv"
PORT_BASE = 0x1000
PORT_STRIDE = 0x100
COUNTER_FIRST_OFFSET = 0x40

# Header mask of every fixed field in the field table
FIELD_MASKS = {
    ("ID", "magic"): "ID_MAGIC_MASK",
    ("ID", "nports"): "ID_NPORTS_MASK",
    ("VERSION", "major"): "VERSION_MAJOR_MASK",
    ("VERSION", "minor"): "VERSION_MINOR_MASK",
    ("APPLY", "go"): "APPLY_GO_MASK",
    ("LOOP_LATENCY", "latency"): "LOOP_LATENCY_MASK",
    ("EPSILON", "constant_mode"): "EPSILON_CONSTANT_MODE_MASK",
    ("EPSILON", "eps_shift"): "EPSILON_SHIFT_MASK",
    ("EPSILON", "eps_const"): "EPSILON_CONST_MASK",
    ("WEIGHT", "hi_shift"): "WEIGHT_HI_SHIFT_MASK",
    ("WEIGHT", "boost_add"): "WEIGHT_BOOST_ADD_MASK",
    ("AGE_THRESHOLD", "threshold"): "AGE_THRESHOLD_MASK",
    ("VOQ_LIMIT", "limit"): "VOQ_LIMIT_MASK",
    ("WINDOW", "degrade_threshold"): "WINDOW_DEGRADE_MASK",
    ("WINDOW", "clear_threshold"): "WINDOW_CLEAR_MASK",
    ("FENCE_CTRL", "fence_on_degrade"): "FENCE_CTRL_ON_DEGRADE_MASK",
    ("IRQ_STATUS", "state_change"): "IRQ_STATE_CHANGE",
    ("IRQ_STATUS", "degraded"): "IRQ_DEGRADED",
    ("IRQ_STATUS", "protocol_error"): "IRQ_PROTOCOL_ERROR",
    ("IRQ_STATUS", "counter_saturation"): "IRQ_COUNTER_SATURATION",
    ("CREDIT_LIMIT", "class 0"): "CREDIT_LIMIT_CLASS0_MASK",
    ("CREDIT_LIMIT", "class 1"): "CREDIT_LIMIT_CLASS1_MASK",
}

# Fields whose bits depend on the port number or the build
PORT_FIELDS = {("ADMIN_ENABLE", "enable"), ("PORT_STATE_0", "state of port p"), ("PORT_STATE_1", "state of port p")}


def plain(cell):
    return cell.replace("``", "").strip()


def list_tables(text):
    """Rows of every list-table, each row a list of cell strings."""
    tables = []
    for block in text.split(".. list-table::")[1:]:
        rows = []
        for line in block.splitlines()[1:]:
            if line.startswith("   * - "):
                rows.append([line[len("   * - "):]])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[len("     - "):])
            elif line.startswith("     ") and rows and line.strip():
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.startswith("   "):
                break
        tables.append(rows)
    return tables


def doc_tables(path=REGISTERS_DOC):
    """Global, per-port and field tables of the register description, keyed by their header row."""
    found = {}
    for rows in list_tables(Path(path).read_text()):
        if rows:
            found[tuple(plain(cell) for cell in rows[0])] = rows[1:]
    return (found[("Address", "Name", "Access", "Reset", "Description")],
            found[("Offset", "Name", "Access", "Reset", "Description")],
            found[("Register", "Bits", "Field", "Reset", "Meaning")])


def header_values(path=REGS_HEADER):
    """Numeric and function-like #defines of the C header, without the CHX_ prefix."""
    numbers = {}
    functions = {}
    for line in Path(path).read_text().splitlines():
        number = re.match(r"^#define\s+CHX_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line.strip())
        function = re.match(r"^#define\s+CHX_(\w+)\(p\)\s+(.+)$", line.strip())
        if number:
            numbers[number.group(1)] = int(number.group(2), 0)
        elif function:
            # Every operand is unsigned, so C division truncates
            body = function.group(2).replace("(unsigned)", "").replace(" / ", " // ")
            body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
            functions[function.group(1)] = re.sub(r"\bCHX_(\w+)", r"chx['\1']", body)
    chx = dict(numbers)
    for name, body in functions.items():
        chx[name] = eval(f"lambda p: {body}", {"chx": chx})
    return chx


def rtl_map(path=CSR_RTL, package=CSR_PKG):
    """Global addresses, port counter order and version fields of the csr RTL."""
    text = Path(path).read_text() + Path(package).read_text()
    addresses = {name: int(value, 16) for name, value in
                 re.findall(r"localparam logic \[APB_ADDR_W-1:0\] ADDR_(\w+) = 16'h([0-9A-Fa-f]+);", text)}
    enum = re.search(r"typedef enum int unsigned \{(.*?)\} port_counter_e;", text, re.S).group(1)
    counters = [name.strip()[len("PORT_"):] for name in enum.split(",") if name.strip()]
    version = {name: int(value) for name, value in
               re.findall(r"localparam logic \[7:0\] VERSION_(MAJOR|MINOR) = 8'd(\d+);", text)}
    return addresses, counters[:-1] if counters[-1] == "COUNTERS" else counters, version


def bit_mask(bits):
    high, _, low = bits.partition(":")
    low = low or high
    return ((1 << (int(high) - int(low) + 1)) - 1) << int(low)


def number(cell):
    text = plain(cell).replace(",", "")
    return int(text, 0) if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", text) else None


def field_rows(fields):
    """(register, field, bits, reset) for every field row, with shared rows split per register."""
    for register_cell, bits, field, reset, _ in fields:
        for register in plain(register_cell).split(","):
            yield register.strip(), plain(field), plain(bits), reset


def check_global(doc=REGISTERS_DOC, header=REGS_HEADER, rtl=CSR_RTL, package=CSR_PKG):
    global_rows, _, _ = doc_tables(doc)
    chx = header_values(header)
    addresses, _, _ = rtl_map(rtl, package)
    print(f"global registers: {len(global_rows)} rows in the register description")
    assert global_rows, "no global register rows parsed"
    for address, name_cell, _, reset, _ in global_rows:
        name = plain(name_cell)
        assert chx[f"{name}_ADDR"] == int(address, 16), f"{name}: header 0x{chx[f'{name}_ADDR']:04X}, doc {address}"
        assert addresses[name] == int(address, 16), f"{name}: RTL 0x{addresses[name]:04X}, doc {address}"
        assert GLOBAL_REGISTERS.get(name) == int(address, 16), f"{name}: model {GLOBAL_REGISTERS.get(name)}, doc {address}"
        if name in SHADOW_RESET:
            assert number(reset) == SHADOW_RESET[name], f"{name}: doc reset {reset}, model 0x{SHADOW_RESET[name]:08X}"
            assert chx[f"{name}_RESET"] == number(reset), f"{name}: header reset 0x{chx[f'{name}_RESET']:08X}"
    assert set(addresses) == {plain(row[1]) for row in global_rows}, "RTL and doc name different global registers"
    assert set(GLOBAL_REGISTERS) == set(addresses), f"model-only or RTL-only registers: {set(GLOBAL_REGISTERS) ^ set(addresses)}"
    header_addresses = {key[:-len("_ADDR")] for key, value in chx.items()
                        if key.endswith("_ADDR") and isinstance(value, int)}
    assert header_addresses == set(addresses), f"header-only or RTL-only addresses: {header_addresses ^ set(addresses)}"


def check_ports(doc=REGISTERS_DOC, header=REGS_HEADER, rtl=CSR_RTL, package=CSR_PKG):
    _, port_rows, _ = doc_tables(doc)
    chx = header_values(header)
    _, counters, _ = rtl_map(rtl, package)
    print(f"per-port registers: {len(port_rows)} rows, {len(counters)} counters in the RTL")
    assert port_rows, "no per-port register rows parsed"
    assert counters == list(PORT_COUNTERS), f"RTL counter order {counters} differs from the model's"
    for offset, name_cell, access, reset, _ in port_rows:
        name = plain(name_cell)
        assert chx[f"{name}_OFFSET"] == int(offset, 16), f"{name}: header offset differs from doc {offset}"
        assert PORT_REGISTERS.get(name) == int(offset, 16), f"{name}: model offset {PORT_REGISTERS.get(name)}, doc {offset}"
        for port in (0, 7, 31):
            assert chx[f"{name}_ADDR"](port) == PORT_BASE + PORT_STRIDE * port + int(offset, 16), (
                f"{name}: header address of port {port}")
        if plain(access) == "counter":
            index = counters.index(name)
            assert COUNTER_FIRST_OFFSET + 4 * index == int(offset, 16), f"{name}: RTL counter {index} at {offset}"
            assert number(reset) == 0, f"{name}: counter reset {reset}"
    credit = next(row for row in port_rows if plain(row[1]) == "CREDIT_LIMIT")
    assert number(credit[3]) == chx["CREDIT_LIMIT_RESET"] == CREDIT_LIMIT_RESET, "CREDIT_LIMIT reset differs"
    assert {plain(row[1]) for row in port_rows if plain(row[2]) == "counter"} == set(counters), "counter sets differ"
    assert set(PORT_REGISTERS) == {plain(row[1]) for row in port_rows}, "model and doc name different port registers"


def check_fields(doc=REGISTERS_DOC, header=REGS_HEADER):
    global_rows, port_rows, fields = doc_tables(doc)
    chx = header_values(header)
    print(f"fields: {len(fields)} rows in the field table")
    register_reset = {plain(row[1]): number(row[3]) for row in global_rows + port_rows}
    composed = {}
    writable = {}
    checked = set()
    for register, field, bits, reset in field_rows(fields):
        if (register, field) in PORT_FIELDS:
            continue
        key = (register if register != "IRQ_ENABLE" else "IRQ_STATUS", field)
        assert key in FIELD_MASKS, f"field {register}.{field} has no header mask in this test"
        mask = bit_mask(bits)
        assert chx[FIELD_MASKS[key]] == mask, (
            f"{register}.{field}: header 0x{chx[FIELD_MASKS[key]]:08X}, doc bits {bits} (0x{mask:08X})")
        shift_name = FIELD_MASKS[key][:-len("_MASK")] + "_SHIFT"
        if FIELD_MASKS[key].endswith("_MASK") and shift_name in chx:
            assert chx[shift_name] == (mask & -mask).bit_length() - 1, f"{register}.{field}: header shift"
        value = number(reset)
        if value is not None:
            composed[register] = composed.get(register, 0) | (value << ((mask & -mask).bit_length() - 1))
        writable[register] = writable.get(register, 0) | mask
        checked.add(key)
    assert checked == set(FIELD_MASKS), f"fields in this test but not in the doc: {set(FIELD_MASKS) - checked}"
    for register, value in composed.items():
        if register_reset.get(register) is not None and register != "ID":
            assert value == register_reset[register], (
                f"{register}: fields compose 0x{value:08X}, register reset 0x{register_reset[register]:08X}")
    for register, mask in SHADOW_MASKS.items():
        assert writable[register] == mask, f"{register}: doc fields 0x{writable[register]:08X}, model 0x{mask:08X}"
    assert composed["VERSION"] == VERSION_WORD, "VERSION fields differ from the model"
    assert composed["ID"] >> 8 == chx["ID_MAGIC"], "ID magic differs between doc and header"


def test_version_reads_one_zero():
    global_rows, _, _ = doc_tables()
    chx = header_values()
    _, _, version = rtl_map()
    doc_reset = number(next(row for row in global_rows if plain(row[1]) == "VERSION")[3])
    word = (chx["VERSION_MAJOR"] << chx["VERSION_MAJOR_SHIFT"]) | (chx["VERSION_MINOR"] << chx["VERSION_MINOR_SHIFT"])
    print(f"VERSION: doc 0x{doc_reset:08X}, header 0x{word:08X}, RTL {version.get('MAJOR')}.{version.get('MINOR')}")
    assert (chx["VERSION_MAJOR"], chx["VERSION_MINOR"]) == (1, 0), "header release is not 1.0"
    assert (version["MAJOR"], version["MINOR"]) == (1, 0), "RTL release is not 1.0"
    assert doc_reset == word == VERSION_WORD == 0x00000100, f"VERSION doc 0x{doc_reset:08X}, header 0x{word:08X}"


def test_port_macros():
    chx = header_values()
    print("port macros: ADMIN_ENABLE and PORT_STATE for ports 0 to 31")
    for port in range(32):
        assert chx["ADMIN_ENABLE_PORT"](port) == 1 << port, f"ADMIN_ENABLE bit of port {port}"
        assert chx["PORT_STATE_ADDR"](port) == chx["PORT_STATE_0_ADDR"] + 4 * (port // 16), f"port {port} state word"
        assert chx["PORT_STATE_MASK"](port) == 3 << (2 * (port % 16)), f"port {port} state bits"


def test_global_addresses_and_resets():
    check_global()


def test_port_offsets_and_resets():
    check_ports()


def test_field_masks_and_resets():
    check_fields()


# One planted disagreement per source, each made in a copy
PLANTED = {
    "header_address": ("header", "CHX_VERSION_ADDR            0x004Cu", "CHX_VERSION_ADDR            0x0048u"),
    "header_field": ("header", "CHX_WINDOW_CLEAR_MASK       0x07FF0000u", "CHX_WINDOW_CLEAR_MASK       0x03FF0000u"),
    "doc_reset": ("doc", "     - 0x00010080", "     - 0x00010081"),
    "rtl_counter_order": ("package", "    PORT_MISMATCHES,\n    PORT_UNEXPECTED,",
                          "    PORT_UNEXPECTED,\n    PORT_MISMATCHES,"),
    "rtl_address": ("rtl", "ADDR_VERSION = 16'h004C", "ADDR_VERSION = 16'h0048"),
}


@pytest.mark.parametrize("name", sorted(PLANTED))
def test_planted_disagreement_is_found(tmp_path, name):
    """Each check fails on a copy of one source with one address, field, reset or order changed."""
    target, old, new = PLANTED[name]
    source = {"header": REGS_HEADER, "doc": REGISTERS_DOC, "rtl": CSR_RTL, "package": CSR_PKG}[target]
    text = source.read_text()
    assert text.count(old) == 1, f"{name}: planted text not found exactly once in {source.name}"
    copy = tmp_path / source.name
    copy.write_text(text.replace(old, new))
    paths = {"doc": REGISTERS_DOC, "header": REGS_HEADER, "rtl": CSR_RTL, "package": CSR_PKG, target: copy}
    print(f"planted {name} in a copy of {source.name}")
    with pytest.raises(AssertionError):
        check_global(paths["doc"], paths["header"], paths["rtl"], paths["package"])
        check_ports(paths["doc"], paths["header"], paths["rtl"], paths["package"])
        check_fields(paths["doc"], paths["header"])


@pytest.mark.parametrize("table, name, value", [
    (GLOBAL_REGISTERS, "VERSION", 0x0048),
    (PORT_REGISTERS, "DROPPED_EDGES", 0x74),
])
def test_planted_model_disagreement_is_found(monkeypatch, table, name, value):
    """The checks fail on a model whose address map moves one register."""
    monkeypatch.setitem(table, name, value)
    print(f"planted {name} at 0x{value:04X} in the model")
    with pytest.raises(AssertionError):
        check_global()
        check_ports()


def test_bench_configuration_layout():
    """The cfg_t layout that the unit benches pack is the model's, field by field."""
    assert packing.CFG_FIELDS == [(name, width) for name, width, _, _ in CFG_FIELDS]


def test_bench_configuration_reset():
    """The reset configuration that the unit benches drive is the live configuration after reset."""
    expected = live_fields(SHADOW_RESET)
    differ = {name: (packing.CFG_RESET[name], value) for name, value in expected.items()
              if packing.CFG_RESET[name] != value}
    assert not differ, f"bench reset values (bench, register reset) that differ: {differ}"


def test_bench_counter_names():
    """The top-level bench reads every per-port counter of the model, in the model's order."""
    assert tuple(apb.COUNTER_NAMES) == PORT_COUNTERS, f"bench {apb.COUNTER_NAMES}, model {PORT_COUNTERS}"
