"""LMS update rules and tap placement, from the specification."""

NUM_PAIRS = 4
NUM_NEXT = NUM_PAIRS * (NUM_PAIRS - 1)
FFE_TAPS = 16
DFE_TAPS = 24
FFE_CLASSES = (5, 5, 6)
FFE_MAIN_TAP = 4
FFE_PRE_TAP = FFE_MAIN_TAP - 1
TX_REG_AGE = 9 + FFE_MAIN_TAP
FFE_REG_AGE = 3
FFE_LINE_DEPTH = FFE_TAPS + FFE_REG_AGE
ROUND = 12

ERR_W = 14
TX_W = 10
FFE_IN_W = 13
COEF_W = 26
GUARD = 8
# DFE taps carry two fraction bits, and their regressor is 4 a
DFE_FRACTION = 2
REG_WIDTH = {"ec_head": 18 + GUARD, "ec_tail": 12 + GUARD, "next": 14 + GUARD,
             "ffe": 14 + GUARD, "dfe": 12 + DFE_FRACTION + GUARD}
GROUPS = ("ec_head", "ec_tail", "next", "ffe", "dfe")

# Echo and NEXT sizes of the two builds
SIZES = {"reduced": (32, 8, 12), "full": (224, 32, 48)}


def configure(size):
    """Set the echo and NEXT sizes and the engine sizes that follow from them."""
    global EC_TAPS, EC_HEAD_TAPS, NEXT_TAPS, TX_LINE_DEPTH, PAIR_LANES, EC_LANES
    global EC_PORT_LANES, FFE_BASE, FFE_PORT_LANES, NEXT_LANES, DFE_LANES
    EC_TAPS, EC_HEAD_TAPS, NEXT_TAPS = SIZES[size]
    TX_LINE_DEPTH = EC_TAPS + TX_REG_AGE
    PAIR_LANES = (EC_TAPS + FFE_TAPS) // ROUND
    EC_LANES = -(-EC_TAPS // 3)
    EC_PORT_LANES = -(-EC_LANES // 4)
    FFE_BASE = (EC_TAPS // 3) // 4
    FFE_PORT_LANES = PAIR_LANES - FFE_BASE
    NEXT_LANES = NEXT_TAPS // ROUND
    DFE_LANES = NUM_PAIRS * DFE_TAPS // ROUND


configure("reduced")


def rs(value, shift):
    """Round half away from zero."""
    return value if shift == 0 else (value + (1 << (shift - 1)) - (value < 0)) >> shift


def tz(value, shift):
    return value >> shift if value >= 0 else -((-value) >> shift)


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def leak(coef, shift):
    return 0 if shift == 0 else tz(coef, shift)


def update(group, coef, err, regressor, mu, lam):
    """New register of one tap. regressor is t, xf or 4 a for the DFE."""
    step = rs(err * regressor, mu)
    if group == "ffe":
        step = -step
    return sat(coef + step - leak(coef, lam), REG_WIDTH[group])


def echo_class_size(slot):
    return (EC_TAPS + 2 - slot) // 3


def ffe_class(tap):
    if tap < FFE_CLASSES[0]:
        return 0
    if tap < FFE_CLASSES[0] + FFE_CLASSES[1]:
        return 1
    return 2


def aggressor(canceller):
    victim, rank = divmod(canceller, NUM_PAIRS - 1)
    others = [p for p in range(NUM_PAIRS) if p != victim]
    return others[rank]


class Tap:
    """One adapted tap: where it is read and written, and what feeds it."""

    def __init__(self, kind, owner, index, port, port_lane, round_pos, err_pair,
                 source_pair, age):
        self.kind = kind
        self.owner = owner
        self.index = index
        self.port = port
        self.port_lane = port_lane
        self.round_pos = round_pos
        self.err_pair = err_pair
        self.source_pair = source_pair
        self.age = age

    @property
    def group(self):
        if self.kind == "echo":
            return "ec_head" if self.index < EC_HEAD_TAPS else "ec_tail"
        return self.kind

    def fixed(self, ref_pair):
        return self.kind == "ffe" and (self.index == FFE_MAIN_TAP or
                                       (self.index == FFE_PRE_TAP and self.owner == ref_pair))

    def __repr__(self):
        return f"{self.kind}[{self.owner}][{self.index}]"


def all_taps():
    """Every tap, placed with the forward map of the specification."""
    taps = []
    for p in range(NUM_PAIRS):
        for j in range(EC_TAPS):
            u = j // 3
            taps.append(Tap("echo", p, j, "ec", (p, u // 4), 3 * (u % 4) + j % 3, p, p,
                            j + TX_REG_AGE))
        for k in range(FFE_TAPS):
            c = ffe_class(k)
            u = echo_class_size(c) + k - sum(FFE_CLASSES[:c])
            taps.append(Tap("ffe", p, k, "ffe", (p, u // 4 - FFE_BASE), 3 * (u % 4) + c, p, p,
                            k + FFE_REG_AGE))
    for c in range(NUM_NEXT):
        for j in range(NEXT_TAPS):
            u = j // 3
            taps.append(Tap("next", c, j, "nx", (c, u // 4), 3 * (u % 4) + j % 3,
                            c // (NUM_PAIRS - 1), aggressor(c), j + TX_REG_AGE))
    for p in range(NUM_PAIRS):
        for k in range(1, DFE_TAPS + 1):
            v = DFE_TAPS * p + k - 1
            taps.append(Tap("dfe", p, k, "slc", (v // ROUND,), v % ROUND, p, p, k - 1))
    return taps


# Step normalization of the canceller groups
GAIN_FRAC = 8
MU_LIMIT = 31
NORMALIZED = ("ec_head", "ec_tail", "next")


def gain_exponent(gain):
    """msb(g) - 8, and -8 for a zero gain."""
    return gain.bit_length() - 1 - GAIN_FRAC if gain else -GAIN_FRAC


def step_shift(group, mu, gain):
    """The shift an update of this group uses, with the victim pair's gain g."""
    if group not in NORMALIZED:
        return mu
    return min(max(mu + gain_exponent(gain), 0), MU_LIMIT)


# Realignment held in window C: the transmit lines move at the edge into
# S = C + 4, qualify is low from S - 2 to S + 40, and a window write whose slot
# lies in S - 2 or S - 1 waits a round
REALIGN_SHIFT = 4
REALIGN_BEFORE = 2
REALIGN_AFTER = 40


def realign_blocked(window, realignments):
    return any(c + REALIGN_SHIFT - REALIGN_BEFORE <= window <= c + REALIGN_SHIFT + REALIGN_AFTER
               for c in realignments)


def line_held(window, realignments):
    """Windows C + 2 and C + 3 of a realignment held in C."""
    return any(c + REALIGN_SHIFT - REALIGN_BEFORE <= window < c + REALIGN_SHIFT
               for c in realignments)


# Alignment move decided in T_d: the pair's block is held in T_d + 1 to
# T_d + 29 and its writes wait in T_d + 1 and T_d + 2
ALIGN_BLOCK_LAST = 29
ALIGN_CARRY_LAST = 2


def pair_held(window, pair, align_decisions):
    return any(p == pair and d + 1 <= window <= d + ALIGN_CARRY_LAST for d, p in align_decisions)


def align_blocked(window, pair, align_decisions):
    return any(p == pair and d + 1 <= window <= d + ALIGN_BLOCK_LAST for d, p in align_decisions)


def write_held(window, tap, realignments, align_decisions=()):
    """Whether a write of this tap whose slot falls in this window waits a round.

    A realignment holds the echo and NEXT taps, and an alignment move only the
    FFE and DFE taps of its own pair.
    """
    if tap.kind in ("echo", "next"):
        return line_held(window, realignments)
    return pair_held(window, tap.owner, align_decisions)


# Restart clear
def clear_round(restart_window):
    """The four windows whose write-backs write 0 after a restart window W.

    The round is the first one that starts after window W + 3, so a canceller
    shift sent before the restart has taken place before its first write."""
    first = ((restart_window + 3) // 4 + 1) * 4
    return range(first, first + 4)


# Coefficient window
WINDOW_NEXT = 0x400
WINDOW_FFE = 0x800
WINDOW_DFE = 0x840
WINDOW_END = 0x8C0
# Cycles from the request to its slot, and from the slot to done
FIRST_SLOT = 3
READ_DONE = 2
WRITE_DONE = 3
ERROR_DONE = 2
WINDOW_BOUND = {"read": 16, "write": 17, "carried": 29}


def window_key(index, pair_map):
    """(kind, owner, tap) that a word index addresses, or None."""
    if index < WINDOW_NEXT:
        pair, tap = index >> 8, index & 0xFF
        return ("echo", pair, tap) if tap < EC_TAPS else None
    if index < WINDOW_FFE:
        canceller, tap = (index - WINDOW_NEXT) >> 6, index & 0x3F
        return ("next", canceller, tap) if canceller < NUM_NEXT and tap < NEXT_TAPS else None
    if index < WINDOW_DFE:
        return ("ffe", (index >> 4) & 3, index & 0xF)
    if index < WINDOW_END:
        lane, tap = (index - WINDOW_DFE) >> 5, (index - WINDOW_DFE) & 0x1F
        return ("dfe", pair_map[lane], tap + 1) if tap < DFE_TAPS else None
    return None


def window_index(kind, owner, tap, pair_map=None):
    """Word index of a tap. DFE taps are addressed by the logical lane of their pair."""
    if kind == "echo":
        return (owner << 8) + tap
    if kind == "next":
        return WINDOW_NEXT + (owner << 6) + tap
    if kind == "ffe":
        return WINDOW_FFE + (owner << 4) + tap
    return WINDOW_DFE + (list(pair_map).index(owner) << 5) + tap - 1


def refused(tap, ref_pair):
    """A write to a tap without an adapted register."""
    return tap.kind == "ffe" and (tap.index == FFE_MAIN_TAP or
                                  (tap.index == FFE_PRE_TAP and tap.owner == ref_pair))


def written_value(tap, wdata):
    """The register a write stores: the low w + 8 bits, sign-extended."""
    width = REG_WIDTH[tap.group]
    value = wdata & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value
