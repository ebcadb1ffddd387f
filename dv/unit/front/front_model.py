"""Window-level model of the AFE interface and the receive front end."""

NUM_PAIRS = 4
SKEW_MAX = 12
LAT_OUT = 11
# Depth SKEW + 1 - alignment, up to SKEW_MAX + 2, and one spare entry
FIFO_ENTRIES = SKEW_MAX + 4
# Transmit line look-ahead and the windows from a follower position to the
# line offset step it causes
LINE_AHEAD = 2
TARGET_DELAY = 3
# The output side acts on a realignment held in window C at the edge that ends
# window C + 17, the window that holds index n_w
REALIGN_OUTPUT_DELAY = 17
PLACEHOLDER = (0, 0, 1)


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def depths(cfg):
    """Deskew depth of every pair, SKEW (clamped) + 1 - alignment."""
    return [min(d, SKEW_MAX) + 1 - a for d, a in zip(cfg["skew"], cfg["align"])]


def rs(value, shift):
    """Rounds half away from zero."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1)) - int(value < 0)) >> shift


class FrontModel:
    """Steps one window at a time.

    Call expected(T) for the values held in window T, then step(T, win) with
    the inputs held in window T (and the ADC word T, already captured).
    """

    def __init__(self, tx_depth):
        self.tx_depth = tx_depth
        self.adc = {}
        self.tx = {}
        self.lpi = {}
        self.data_start = {}
        self.slc = {}
        self.cfg = {}
        # Loop states held in window -1, the cycles before the first strobe
        self.gain_acc = {-1: [128 << 8] * NUM_PAIRS}
        self.blw_acc = {-1: [0] * NUM_PAIRS}
        self.pga = {-1: [32] * NUM_PAIRS}
        self.peak = [0] * NUM_PAIRS
        self.block = 0
        self.clip_hold_count = {-1: [0] * NUM_PAIRS}
        self.clip_count = {-1: [0] * NUM_PAIRS}
        self.clip_any = {}
        self.resid = {}
        # Deskew FIFOs: written history and unread count per pair
        self.history = [[] for _ in range(NUM_PAIRS)]
        self.unread = [0] * NUM_PAIRS
        self.started = False
        self.depth_prev = [0] * NUM_PAIRS
        self.lanes = {}
        self.second = {}
        self.late_memo = {}
        self.realign = {}
        self.overflow = False
        # Follower positions held in each window and the line offsets
        self.targets = {}
        self.offsets = [0]

    # Values held in window T
    def blw(self, t, p):
        return sat(self.blw_acc[t][p] >> 4, 27)

    def gain(self, t, p):
        return self.gain_acc[t][p] >> 8

    def junction_gain(self, t, p):
        return self.gain_acc[t][p] >> 4

    def ffe_x(self, t, p):
        if t - 2 not in self.resid:
            return 0
        product = self.resid[t - 2][p] * self.junction_gain(t - 1, p)
        return sat(rnd(product, 13), 13)

    def map_lanes(self, heads, cfg):
        """Applies the pair map and polarity to the four FIFO heads."""
        soft, dec, erasure = [], [], []
        for lane in range(NUM_PAIRS):
            s, d, e = heads[cfg["pair_map"][lane]]
            if cfg["polarity"][lane]:
                s = min(-s, (1 << 13) - 1)
                d = -d
            soft.append(s)
            dec.append(d)
            erasure.append(e)
        return soft, dec, erasure

    def line_offset(self, t):
        """o[t + 1] = o[t] + sgn(f[t - 3] - o[t]), 0 before window 1."""
        if t <= 0:
            return 0
        while len(self.offsets) <= t:
            last = len(self.offsets) - 1
            due = self.targets.get(last - TARGET_DELAY, 0)
            offset = self.offsets[last]
            self.offsets.append(offset + (due > offset) - (due < offset))
        return self.offsets[t]

    def pcs(self, t):
        """Lane outputs (valid, soft, dec, erasure) held in slot 0 of window t.
        A read at the window edge uses the pair map held in window t - 1, and
        a window without a read keeps the last symbol read."""
        if t < 0:
            return (False, [0] * 4, [0] * 4, [0] * 4)
        if t in self.lanes:
            return (True,) + self.map_lanes(self.lanes[t], self.cfg[t - 1])
        return (False,) + self.pcs_late(t - 1, 2)[1:]

    def pcs_late(self, t, slot):
        """Lane outputs held in slot 1 or 2 of window t, valid in slot 1 only.
        The second read uses the pair map held in window t."""
        if t not in self.late_memo:
            if t in self.second:
                self.late_memo[t] = (True,) + self.map_lanes(self.second[t], self.cfg[t])
            else:
                self.late_memo[t] = (False,) + self.pcs(t)[1:]
        valid, soft, dec, erasure = self.late_memo[t]
        return (valid and slot == 1, soft, dec, erasure)

    def pcs_latency(self, t):
        """The same outputs from the latency rule, valid while no bubble has
        occurred. A window without a read only checks the valid bit."""
        idle = (False,) + self.pcs(t)[1:]
        if t < 1 or t - 1 not in self.cfg:
            return idle
        cfg = self.cfg[t - 1]
        depth = depths(cfg)
        if t < LAT_OUT + max(depth):
            return idle
        soft, dec, erasure = [], [], []
        for lane in range(NUM_PAIRS):
            pair = cfg["pair_map"][lane]
            n = t - LAT_OUT - depth[pair]
            s, d, _ = self.slc[n + 9]["out"][pair]
            if cfg["polarity"][lane]:
                s = min(-s, (1 << 13) - 1)
                d = -d
            soft.append(s)
            dec.append(d)
            erasure.append(0)
        return (True, soft, dec, erasure)

    def expected(self, t):
        out = {}
        out["adc_s0"] = self.adc.get(t, [0] * 4)
        start = t - LINE_AHEAD - self.line_offset(t)
        out["txline"] = [[self.tx.get(start - a, [0] * 4)[p] for a in range(self.tx_depth)]
                         for p in range(NUM_PAIRS)]
        out["line_offset"] = self.line_offset(t)
        out["lpi"] = self.lpi.get(t, 0)
        out["data_start"] = self.data_start.get(t, 0)
        out["phase"] = t % 4
        out["run"] = int(t >= 0)
        out["pcs"] = self.pcs(t)
        out["pcs_latency"] = self.pcs_latency(t)
        out["ffe_x"] = [self.ffe_x(t, p) for p in range(NUM_PAIRS)]
        out["pga"] = list(self.pga[t])
        out["clip_block"] = [int(c != 0) for c in self.clip_hold_count[t]]
        out["clip_count"] = list(self.clip_count[t])
        out["clip_event"] = int(self.clip_any.get(t - 1, False))
        out["gain"] = [self.gain(t, p) for p in range(NUM_PAIRS)]
        out["gain_acc"] = list(self.gain_acc[t])
        out["blw_acc"] = list(self.blw_acc[t])
        return out

    def capture(self, n, adc, tx, lpi, data_start):
        """Word n, sampled at the edge that ends window n - 1."""
        self.adc[n] = list(adc)
        self.tx[n] = list(tx)
        self.lpi[n] = lpi
        self.data_start[n] = data_start

    def deskew(self, t, win):
        """Deskew FIFOs at the edge that ends window t."""
        cfg = win["cfg"]
        depth = depths(cfg)
        changed = depth != self.depth_prev
        if not self.started or changed:
            # Line up on the newest depth + 1 entries of each pair
            for p in range(NUM_PAIRS):
                self.unread[p] = min(len(self.history[p]), FIFO_ENTRIES, depth[p] + 1)
        read = all(self.unread[p] > depth[p] for p in range(NUM_PAIRS))
        if read:
            self.lanes[t + 1] = self.read()
        # A depth that a pair has not filled yet keeps every pair aligning
        self.started = read or (self.started and not changed)

        # A forward realignment drops index n_w, a backward one writes a
        # placeholder ahead of it. The real entries carry no erasure.
        direction = self.realign.get(t - REALIGN_OUTPUT_DELAY)
        for p in range(NUM_PAIRS):
            entries = []
            if direction == "backward":
                entries.append(PLACEHOLDER)
            if win["valid"][p] and direction != "forward":
                soft, dec, _ = win["out"][p]
                entries.append((soft, dec, 0))
            for entry in entries:
                self.history[p] = self.history[p][-FIFO_ENTRIES + 1:] + [entry]
                self.unread[p] += 1
            if self.unread[p] > FIFO_ENTRIES:
                self.overflow = True
                self.unread[p] = FIFO_ENTRIES
        self.depth_prev = depth

        # Second read at the end of slot 0 when every pair kept a surplus
        if read and all(self.unread[p] >= depth[p] + 2 for p in range(NUM_PAIRS)):
            self.second[t + 1] = self.read()

    def read(self):
        """Takes the heads of the four FIFOs, one entry per pair."""
        heads = [self.history[p][-self.unread[p]] for p in range(NUM_PAIRS)]
        self.unread = [u - 1 for u in self.unread]
        return heads

    def step(self, t, win):
        cfg = win["cfg"]
        self.cfg[t] = cfg
        self.slc[t] = win
        self.realign[t] = win.get("realign")
        self.targets[t] = win["target"]
        adc = self.adc.get(t, [0] * 4)
        self.deskew(t, win)

        # Summing junction, rounded residual of index t - 4
        resid = []
        for p in range(NUM_PAIRS):
            word = self.adc.get(t - 4, [0] * 4)[p]
            r = (word << 15) - win["ec"][p] - sum(win["nx"][3 * p + i] for i in range(3))
            r -= self.blw(t, p)
            assert -(1 << 29) <= r < (1 << 29)
            resid.append(rnd(r, 11))
        self.resid[t] = resid

        # Gain and wander loops
        gain_next, blw_next = [], []
        for p in range(NUM_PAIRS):
            acc = self.gain_acc[t][p]
            err = win["err"][p]
            if win["state"] == 0 or win["restart"]:
                acc = cfg["gain_init"] << 8
            elif win["gain_en"] and win["qualify"][p]:
                acc -= rs(err * win["unreduced"][p], cfg["gain_shift"])
                acc = max(0, min((1 << 24) - 1, acc))
            gain_next.append(acc)
            wacc = self.blw_acc[t][p]
            if win["restart"]:
                wacc = 0
            elif win["blw_en"] and win["qualify"][p]:
                wacc = sat(wacc + (err << cfg["blw_shift"]), 32)
            blw_next.append(wacc)
        self.gain_acc[t + 1] = gain_next
        self.blw_acc[t + 1] = blw_next

        # AGC
        pga = list(self.pga[t])
        if win["restart"]:
            pga = [32] * NUM_PAIRS
            self.block = 0
            self.peak = [0] * NUM_PAIRS
        elif win["agc_en"]:
            last = self.block == 255
            for p in range(NUM_PAIRS):
                peak = max(self.peak[p], abs(adc[p]))
                if last:
                    if peak >= cfg["agc_high"]:
                        pga[p] = max(pga[p] - 1, 0)
                    elif peak < cfg["agc_low"]:
                        pga[p] = min(pga[p] + 1, 63)
                    peak = 0
                self.peak[p] = peak
            self.block = (self.block + 1) % 256
        else:
            self.block = 0
            self.peak = [0] * NUM_PAIRS
        self.pga[t + 1] = pga

        # Clip block and count
        clips = [a in (-1024, 1023) for a in adc]
        self.clip_any[t] = any(clips)
        self.clip_hold_count[t + 1] = [
            24 + cfg["clip_hold"] if c else max(b - 1, 0)
            for c, b in zip(clips, self.clip_hold_count[t])]
        self.clip_count[t + 1] = [min(k + c, 65535) for c, k in zip(clips, self.clip_count[t])]
