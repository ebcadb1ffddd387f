"""The C register header and the lor_csr bench model against the tables of doc/interface.rst."""

import re
import shutil
import subprocess

import pytest

import lorsim
from csr_model import RW_REGS

HEADER = lorsim.REPO / "sw" / "lor_regs.h"
INTERFACE = lorsim.REPO / "doc" / "interface.rst"

NUM_PAIRS = 4
GROUP_FIELDS = ["MU_ACQ", "MU_TRACK", "LEAK", "START", "FREEZE"]

# Field mask macros of the header, per register of the map
FIELD_MACROS = {
    "CTRL": [f"LOR_CTRL_{f}_MASK" for f in ("START", "SOFT_RESET", "ROLE_MASTER", "REF_PAIR")],
    "STATUS": [f"LOR_STATUS_{f}_MASK" for f in ("STATE", "EXPORT_READY", "DP_READY", "DATA_MODE",
                                                 "PHASE_ACQUIRED", "DIAG_BUSY", "LINE_BLOCK",
                                                 "FREQ_LOCKED", "ALIGN_DONE")]
    + [f"LOR_STATUS_MSE_ALARM_MASK({p})" for p in range(NUM_PAIRS)],
    "LOOP_START": [f"LOR_LOOP_START_{f}_MASK" for f in ("GAIN", "BLW", "TED")],
    "LOOP_GAIN": [f"LOR_LOOP_GAIN_{f}_MASK" for f in ("GAIN_SHIFT", "BLW_SHIFT", "TED_KP",
                                                      "TED_KI")],
    "GAIN_INIT": ["LOR_GAIN_INIT_VALUE_MASK"],
    "AGC": ["LOR_AGC_HIGH_MASK", "LOR_AGC_LOW_MASK"],
    "IMPULSE": ["LOR_IMPULSE_CLIP_HOLD_MASK", "LOR_IMPULSE_THRESHOLD_MASK"],
    "MSE_CTRL": ["LOR_MSE_CTRL_SHIFT_MASK"],
    "SKEW": [f"LOR_SKEW_DEPTH_MASK({p})" for p in range(NUM_PAIRS)],
    "PAIR_MAP": [f"LOR_PAIR_MAP_LANE_MASK({i})" for i in range(NUM_PAIRS)]
    + [f"LOR_PAIR_MAP_POL_MASK({i})" for i in range(NUM_PAIRS)],
    "COUNT_p": ["LOR_COUNT_CLIP_MASK", "LOR_COUNT_IMPULSE_MASK"],
    "PGA": [f"LOR_PGA_CODE_MASK({p})" for p in range(NUM_PAIRS)],
    "PHASE": [f"LOR_PHASE_{f}_MASK" for f in ("CODE", "LINE_OFFSET", "GEAR")],
    "GAIN_p": ["LOR_GAIN_VALUE_MASK"],
    "TED_CTRL": [f"LOR_TED_CTRL_{f}_MASK" for f in ("TARGET", "SLEW", "DEADBAND")],
    "TED_ACQUIRE": ["LOR_TED_ACQUIRE_WINDOWS_MASK"],
    "ALARM_CTRL": [f"LOR_ALARM_CTRL_{f}_MASK" for f in ("HOLDOFF", "RETRAIN_STATE", "ENABLE")],
    "ALARM_THRESH": ["LOR_THRESH_VALUE_MASK"],
    "DIAG_CTRL": [f"LOR_DIAG_CTRL_{f}_MASK" for f in ("START", "PAIR", "FIRST_TAP", "TAP_LENGTH")],
    "RESTARTS": ["LOR_RESTARTS_STARTUP_MASK", "LOR_RESTARTS_RETRAIN_MASK"],
    "TED_HOLD": ["LOR_TED_HOLD_LEVEL_MASK", "LOR_TED_HOLD_STEP_MASK"],
    "SNR_p": ["LOR_SNR_VALUE_MASK"],
    "DIAG_TAP": ["LOR_DIAG_TAP_VALUE_MASK"],
    "DIAG_AMPLITUDE": ["LOR_DIAG_AMPLITUDE_VALUE_MASK"],
    "DIAG_DISTANCE": ["LOR_DIAG_DISTANCE_VALUE_MASK"],
    "ALIGN": [f"LOR_ALIGN_PAIR_MASK({p})" for p in range(NUM_PAIRS)],
    "TED_GEAR": [f"LOR_TED_GEAR_{f}_MASK" for f in ("KP_ACQ", "KI_ACQ", "STEP")],
    "TED_FREQ": ["LOR_TED_FREQ_START_MASK"],
    "ALIGN_CTRL": [f"LOR_ALIGN_CTRL_{f}_MASK" for f in ("ENABLE", "DWELL", "MINUS", "LEVEL",
                                                        "PLUS", "SETTLE")],
}
for _name in ("AGC", "ECHO", "FFE", "NEXT", "DFE", "REFRESH"):
    FIELD_MACROS[f"DURATION_{_name}"] = ["LOR_DURATION_WINDOWS_MASK"]
for _name in ("EC_HEAD", "EC_TAIL", "NEXT", "FFE", "DFE"):
    FIELD_MACROS[f"GROUP_{_name}"] = [f"LOR_GROUP_{f}_MASK" for f in GROUP_FIELDS]
for _name in ("ECHO", "FFE", "NEXT", "DFE", "DATA"):
    FIELD_MACROS[f"MSE_THRESH_{_name}"] = ["LOR_THRESH_VALUE_MASK"]

# Window blocks of the coefficient table and their header macros
WINDOW_MACROS = {"Echo": "LOR_COEF_ECHO_OFFSET", "NEXT": "LOR_COEF_NEXT_OFFSET",
                 "FFE": "LOR_COEF_FFE_OFFSET", "DFE": "LOR_COEF_DFE_OFFSET"}


def list_tables(text):
    """Every list-table of an rst text as rows of cell strings."""
    tables = []
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        rows = []
        for line in block.splitlines()[1:]:
            if line.strip() and not line.startswith("   "):
                break
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - "):
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
        tables.append(rows)
    return tables


def table_with_header(header):
    for rows in list_tables(INTERFACE.read_text()):
        if rows and rows[0] == header:
            return rows[1:]
    raise AssertionError(f"no table {header} in {INTERFACE.name}")


def product_form(expression):
    """Write '0x400 p' and '4 (k - 1)' as Python products."""
    expression = expression.replace("`", "")
    return re.sub(r"(0x[0-9a-fA-F]+(?![0-9a-fA-F])|(?<!\w)\d+(?![\dx])|\))\s*(?=[a-z(])",
                  r"\1*", expression)


def field_mask(fields, previous):
    """Bits named by the [hi:lo] ranges of a fields cell, over every pair or lane."""
    if fields == "as above":
        return previous
    ranges = re.findall(r"\[([^\]]+)\]", fields)
    if not ranges:
        return 0xFFFFFFFF
    mask = 0
    for text in ranges:
        text = product_form(text)
        for index in range(NUM_PAIRS):
            scope = {"p": index, "i": index}
            bounds = [eval(part, {}, scope) for part in text.split(":")]
            high, low = bounds[0], bounds[-1]
            mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


def register_map():
    """Rows of the register table: name, offsets per pair, access, reset, field mask, fields."""
    rows = table_with_header(["Address", "Name", "Access", "Reset", "Fields"])
    registers = {}
    previous = None
    for address, name, access, reset, fields in rows:
        if " to " in address:
            continue
        expression = product_form(address)
        offsets = sorted({eval(expression, {}, {"p": p}) for p in range(NUM_PAIRS)})
        mask = field_mask(fields, previous)
        previous = mask
        registers[name] = (offsets, access, int(reset, 0), mask, fields)
    return registers


def compile_and_run(tmp_path, lines):
    if shutil.which("gcc") is None:
        pytest.fail("gcc is needed to check the C header")
    source = tmp_path / "regs.c"
    body = ['#include <stdio.h>', f'#include "{HEADER}"', "int main(void) {"]
    body += lines + ["  return 0;", "}"]
    source.write_text("\n".join(body) + "\n")
    binary = tmp_path / "regs"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-o", str(binary), str(source)],
                   check=True)
    out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {row.split()[0]: [int(v) for v in row.split()[1:]] for row in out.splitlines()}


def test_header_matches_register_map(tmp_path):
    registers = register_map()
    irq_rows = table_with_header(["Bit", "Name", "Event"])
    irq_macros = [f"LOR_IRQ_{name}_MASK" for _, name, _ in irq_rows]
    FIELD_MACROS["IRQ_STATUS"] = irq_macros
    FIELD_MACROS["IRQ_ENABLE"] = irq_macros
    assert len(registers) >= 40
    assert set(FIELD_MACROS) <= set(registers), set(FIELD_MACROS) - set(registers)

    lines = []
    for name, (offsets, _, _, _, _) in registers.items():
        prefix = "LOR_" + name.removesuffix("_p")
        if len(offsets) == 1:
            values = [f"(unsigned)({prefix}_OFFSET)"]
        else:
            values = [f"(unsigned)({prefix}_OFFSET({p}))" for p in range(NUM_PAIRS)]
        values.append(f"(unsigned)({prefix}_RESET)")
        macros = FIELD_MACROS.get(name)
        if macros:
            values.append("(unsigned)(" + " | ".join(f"({m})" for m in macros) + ")")
        formats = " ".join(["%u"] * len(values))
        lines.append(f'  printf("{name} {formats}\\n", {", ".join(values)});')
    for bit, name, _ in irq_rows:
        lines.append(f'  printf("IRQ_{name} %u\\n", (unsigned)(LOR_IRQ_{name}_SHIFT));')
    seen = compile_and_run(tmp_path, lines)

    for name, (offsets, _, reset, mask, _) in registers.items():
        row = seen[name]
        assert row[:len(offsets)] == offsets, f"{name}: header offsets {row[:len(offsets)]}"
        assert row[len(offsets)] == reset, f"{name}: header reset {row[len(offsets)]:#x}"
        if name in FIELD_MACROS:
            assert row[-1] == mask, f"{name}: header fields {row[-1]:#x}, map {mask:#x}"
    for bit, name, _ in irq_rows:
        assert seen[f"IRQ_{name}"] == [int(bit)], f"IRQ {name}"


def test_header_matches_coefficient_window(tmp_path):
    rows = table_with_header(["Block", "Byte address", "Taps", "Register bits"])
    assert len(rows) == len(WINDOW_MACROS)
    samples = []
    lines = []
    for block, address, _, _ in rows:
        macro = next(m for key, m in WINDOW_MACROS.items() if block.startswith(key))
        expression = product_form(address)
        outer = "c" if "c" in re.findall(r"[a-z]", expression) else (
            "i" if "i" in re.findall(r"[a-z]", expression) else "p")
        inner = "k" if "k" in expression else "j"
        for first, second in ((0, 1), (1, 2), (3, 5), (2, 7)):
            expected = eval(expression, {}, {outer: first, inner: second})
            key = f"{macro}_{first}_{second}"
            samples.append((key, expected))
            lines.append(f'  printf("{key} %u\\n", (unsigned)({macro}({first}, {second})));')
    seen = compile_and_run(tmp_path, lines)
    for key, expected in samples:
        assert seen[key] == [expected], f"{key}: header {seen[key][0]:#x}, map {expected:#x}"


def test_model_matches_register_map():
    """The read-write registers of the bench model are those of the map."""
    registers = register_map()
    read_write = {offsets[0]: (mask, reset, fields)
                  for offsets, access, reset, mask, fields in registers.values() if access == "RW"}
    assert set(read_write) == set(RW_REGS)
    for offset, (mask, reset, fields) in read_write.items():
        # Bits that read 0 are not stored
        unread = field_mask(", ".join(re.findall(r"\[[^\]]+\] \w+ \(reads 0\)", fields)), 0)
        if "reads 0" not in fields:
            unread = 0
        assert RW_REGS[offset] == (mask & ~unread, reset), (
            f"{offset:#06x}: model {RW_REGS[offset]}, map {(mask & ~unread, reset)}")
