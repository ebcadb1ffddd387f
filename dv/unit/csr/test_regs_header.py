"""The C register header against the register map used by the lor_csr bench."""

import shutil
import subprocess

import pytest

import lorsim
from csr_model import RW_REGS

HEADER = lorsim.REPO / "sw" / "lor_regs.h"

# Register name, offset macro, reset macro and the field masks that make up its
# implemented bits
REGS = [
    ("CTRL", "LOR_CTRL", ["LOR_CTRL_START_MASK", "LOR_CTRL_SOFT_RESET_MASK",
                          "LOR_CTRL_ROLE_MASTER_MASK", "LOR_CTRL_REF_PAIR_MASK"]),
    ("IRQ_ENABLE", "LOR_IRQ_ENABLE", ["LOR_IRQ_EXPORT_READY_MASK", "LOR_IRQ_DATA_MODE_MASK",
                                      "LOR_IRQ_CLIP_MASK"]),
] + [(f"DURATION_{n}", f"LOR_DURATION_{n}", ["LOR_DURATION_WINDOWS_MASK"])
     for n in ("AGC", "ECHO", "FFE", "NEXT", "DFE", "REFRESH")] + [
    (f"GROUP_{n}", f"LOR_GROUP_{n}", ["LOR_GROUP_MU_ACQ_MASK", "LOR_GROUP_MU_TRACK_MASK",
                                      "LOR_GROUP_LEAK_MASK", "LOR_GROUP_START_MASK",
                                      "LOR_GROUP_FREEZE_MASK"])
    for n in ("EC_HEAD", "EC_TAIL", "NEXT", "FFE", "DFE")] + [
    ("LOOP_START", "LOR_LOOP_START", ["LOR_LOOP_START_GAIN_MASK", "LOR_LOOP_START_BLW_MASK",
                                      "LOR_LOOP_START_TED_MASK"]),
    ("LOOP_GAIN", "LOR_LOOP_GAIN", ["LOR_LOOP_GAIN_GAIN_SHIFT_MASK", "LOR_LOOP_GAIN_BLW_SHIFT_MASK",
                                    "LOR_LOOP_GAIN_TED_KP_MASK", "LOR_LOOP_GAIN_TED_KI_MASK"]),
    ("GAIN_INIT", "LOR_GAIN_INIT", ["LOR_GAIN_INIT_VALUE_MASK"]),
    ("AGC", "LOR_AGC", ["LOR_AGC_HIGH_MASK", "LOR_AGC_LOW_MASK"]),
    ("IMPULSE", "LOR_IMPULSE", ["LOR_IMPULSE_CLIP_HOLD_MASK", "LOR_IMPULSE_THRESHOLD_MASK"]),
    ("MSE_CTRL", "LOR_MSE_CTRL", ["LOR_MSE_CTRL_SHIFT_MASK"]),
    ("SKEW", "LOR_SKEW", [f"LOR_SKEW_DEPTH_MASK({p})" for p in range(4)]),
    ("PAIR_MAP", "LOR_PAIR_MAP", [f"LOR_PAIR_MAP_LANE_MASK({i})" for i in range(4)]
     + [f"LOR_PAIR_MAP_POL_MASK({i})" for i in range(4)]),
]

# Read-only registers with their documented offsets and reset values
READ_ONLY = [
    ("LOR_ID", 0x0000, 0x4C4F4543), ("LOR_STATUS", 0x0008, 0), ("LOR_IRQ_STATUS", 0x000C, 0),
    ("LOR_PGA", 0x00A0, 0x20202020), ("LOR_PHASE", 0x00A4, 0),
]


def test_header_matches_map(tmp_path):
    if shutil.which("gcc") is None:
        pytest.fail("gcc is needed to check the C header")
    lines = ['#include <stdio.h>', f'#include "{HEADER}"', "int main(void) {"]
    for name, prefix, masks in REGS:
        mask = " | ".join(f"({m})" for m in masks)
        lines.append(f'  printf("{name} %u %u %u\\n", (unsigned)({prefix}_OFFSET), '
                     f'(unsigned)({prefix}_RESET), (unsigned)({mask}));')
    for macro, _, _ in READ_ONLY:
        lines.append(f'  printf("{macro} %u %u\\n", (unsigned)({macro}_OFFSET), '
                     f'(unsigned)({macro}_RESET));')
    for p in range(4):
        lines.append(f'  printf("PAIR {p} %u %u %u\\n", (unsigned)LOR_MSE_OFFSET({p}), '
                     f'(unsigned)LOR_COUNT_OFFSET({p}), (unsigned)LOR_GAIN_OFFSET({p}));')
    lines += ["  return 0;", "}"]
    source = tmp_path / "regs.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "regs"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-o", str(binary), str(source)],
                   check=True)
    out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    rows = [line.split() for line in out.splitlines()]

    seen = {row[0]: [int(v) for v in row[1:]] for row in rows if row[0] != "PAIR"}
    for name, prefix, _ in REGS:
        offset, reset, mask = seen[name]
        assert offset in RW_REGS, f"{name}: offset {offset:#x} is not a read-write register"
        assert (mask, reset) == RW_REGS[offset], (
            f"{name}: header mask {mask:#x} reset {reset:#x}, map {RW_REGS[offset]}")
    assert len({seen[name][0] for name, _, _ in REGS}) == len(RW_REGS)
    for macro, offset, reset in READ_ONLY:
        assert seen[macro] == [offset, reset], f"{macro}: {seen[macro]}"
    pairs = [row for row in rows if row[0] == "PAIR"]
    for row in pairs:
        p = int(row[1])
        assert [int(v) for v in row[2:]] == [0x80 + 4 * p, 0x90 + 4 * p, 0xA8 + 4 * p]
