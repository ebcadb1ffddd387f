"""Coefficient window decode and the timing of one access."""

from dataclasses import dataclass

from .fixed import wrap
from .slots import (DFE_TAPS, FFE_MAIN, FFE_PRECURSOR, PAIRS, TAPS_PER_LANE, dfe_entry, echo_entry,
                    ffe_entry, next_entry)

GUARD = 8
ECHO_BASE = 0x8000
NEXT_BASE = 0x9000
FFE_BASE = 0xA000
DFE_BASE = 0xA100
# lor_csr answers an unmapped address or a partial-strobe write with no wait
# and sends no request, lor_lms refuses a fixed or pinned tap after decoding
REFUSED_CYCLES = 2
DECODE_CYCLES = 3
READ_CYCLES = 2
WRITE_CYCLES = 3
CANCELLER_GROUPS = ("ec_head", "ec_tail", "next")


@dataclass(frozen=True)
class Target:
    """One tap of the window: its group view, row, column and round cycle."""
    group: str
    row: int
    column: int
    width: int
    round_cycle: int
    pinned: bool = False


def _cycle(entry):
    return 3 * entry.phase + entry.slot


def decode(addr, sizes, pair_map, ref_pair):
    """Tap behind a window byte address, or None where the window has no tap.

    pair_map and ref_pair are the values that the request takes in cycle A, as
    RefModel.coef_request describes them.
    """
    addr &= 0xFFFC
    if ECHO_BASE <= addr < ECHO_BASE + 0x400 * PAIRS:
        pair, tap = divmod(addr - ECHO_BASE, 0x400)
        tap >>= 2
        if tap >= sizes.ec_taps:
            return None
        cycle = _cycle(echo_entry(sizes, pair, tap))
        if tap < sizes.ec_head:
            return Target("ec_head", pair, tap, 18 + GUARD, cycle)
        return Target("ec_tail", pair, tap - sizes.ec_head, 12 + GUARD, cycle)
    if NEXT_BASE <= addr < NEXT_BASE + 0x100 * 3 * PAIRS:
        canceller, tap = divmod(addr - NEXT_BASE, 0x100)
        tap >>= 2
        if tap >= sizes.next_taps:
            return None
        return Target("next", canceller, tap, 14 + GUARD, _cycle(next_entry(sizes, canceller, tap)))
    if FFE_BASE <= addr < FFE_BASE + 0x40 * PAIRS:
        pair, tap = divmod(addr - FFE_BASE, 0x40)
        tap >>= 2
        pinned = tap == FFE_MAIN or (tap == FFE_PRECURSOR and pair == ref_pair)
        return Target("ffe", pair, tap, 14 + GUARD, _cycle(ffe_entry(sizes, pair, tap)), pinned)
    if DFE_BASE <= addr < DFE_BASE + 0x80 * PAIRS:
        lane, offset = divmod(addr - DFE_BASE, 0x80)
        tap = (offset >> 2) + 1
        if tap > DFE_TAPS:
            return None
        pair = pair_map[lane]
        return Target("dfe", pair, tap - 1, 14 + GUARD, _cycle(dfe_entry(pair, tap)))
    return None


@dataclass
class CoefAccess:
    """One window access as lor_csr and lor_lms serve it.

    Cycles are counted as 3 * window + slot. request is cycle A, the first
    access cycle of the APB transfer, in which lor_csr raises the request.
    slot_cycle is M (None for an error) and done the cycle in which PREADY
    completes the transfer. err gives PSLVERR. rdata is the 32-bit word a
    read returns, None until the model has stepped the window of M.
    """
    addr: int
    write: bool
    wdata: int
    request: int
    target: Target = None
    slot_cycle: int = None
    done: int = 0
    err: bool = False
    rdata: int = None
    value: int = None

    @property
    def slot_window(self):
        return None if self.slot_cycle is None else self.slot_cycle // 3

    @property
    def done_window(self):
        return self.done // 3

    @property
    def done_slot(self):
        return self.done % 3


def plan_access(addr, write, wdata, window, slot, sizes, pair_map, ref_pair, strobe=0xF):
    """Decodes one access taken in slot `slot` of window `window` and times it."""
    request = 3 * window + slot
    access = CoefAccess(addr & 0xFFFC, bool(write), wdata & 0xFFFF_FFFF, request)
    target = decode(addr, sizes, pair_map, ref_pair)
    if target is None or (write and strobe & 0xF != 0xF):
        access.err = True
        access.done = request
        if not write:
            access.rdata = 0
        return access
    if write and target.pinned:
        access.err = True
        access.done = request + REFUSED_CYCLES
        return access
    access.target = target
    first = request + DECODE_CYCLES
    access.slot_cycle = first + (target.round_cycle - first) % TAPS_PER_LANE
    access.done = access.slot_cycle + (WRITE_CYCLES if write else READ_CYCLES)
    if write:
        access.value = wrap(access.wdata, target.width)
    return access


def carried_by(target, line_move, moving_pairs):
    """Whether an event next to the slot carries a write of this tap a round on.

    line_move is a realignment whose carry windows hold the slot, and
    moving_pairs the physical pairs whose alignment moves do. A line move
    concerns only the canceller taps, and a move only its own pair's FFE and
    DFE taps.
    """
    if target.group in CANCELLER_GROUPS:
        return bool(line_move)
    return target.row in moving_pairs


def register_word(value):
    """Register value as the 32-bit read word."""
    return int(value) & 0xFFFF_FFFF

