Lorient-EC specification
========================

Lorient-EC is the receive DSP of a four-pair 2.5GBASE-T PHY. It runs on one
600 MHz clock with three cycles per 200 Mbaud symbol. Each pair's ADC word has
its echo, its three NEXT terms and its baseline wander subtracted, is scaled by
a digital gain, equalized by a 16-tap FFE and sliced. One shared LMS engine
adapts every coefficient, a timing loop steers the AFE's sampling phase and a
sequencer walks the start-up order. This document fixes every number that the
RTL and the bit-exact reference model must agree on. The ports and registers
are in ``interface.rst``.

Notation
--------

All values are two's complement integers. We write

* ``rnd(v, s)`` for ``(v + 2^(s-1)) >> s`` when ``s >= 1`` and ``v`` when
  ``s = 0``, where ``>>`` is an arithmetic shift (floor). Halves round up.
* ``rs(v, s)`` for ``(v + 2^(s-1) - [v < 0]) >> s`` when ``s >= 1`` and
  ``v`` when ``s = 0``, where ``[v < 0]`` is 1 for a negative ``v``. Halves
  round away from zero, so the rounding has no bias (``rs(-6, 2) = -2``,
  ``rs(-5, 2) = -1``, ``rs(6, 2) = 2``).
* ``sat(v, w)`` for ``v`` clamped to ``[-2^(w-1), 2^(w-1) - 1]``.
* ``tz(v, s)`` for the shift toward zero: ``v >> s`` for ``v >= 0`` and
  ``-((-v) >> s)`` for ``v < 0``.
* ``floor`` shifts as ``>>>`` in SystemVerilog and ``>>`` in Python.

Time base
---------

A modulo-3 slot counter and a modulo-4 phase counter run from the release of
the datapath reset. The slot counter is 0 in the first cycle after the release
and the strobe to the AFE is high in every slot-2 cycle, so the first strobe
is in the third cycle. The ADC, transmit and PCS inputs are sampled at the
clock edge that ends a strobe cycle, and the first word sampled is word 0.

The three cycles that follow the capture of word ``n`` form *window* ``n``,
with slots 0, 1 and 2. The edge that ends slot 2 is the *window edge*, and it
is also the edge that captures word ``n + 1``. The three cycles up to and
including the first strobe cycle belong to no window. The round phase of
window ``T`` is ``q = T mod 4``, so the phase counter is 0 in window 0.

Every symbol-rate value that passes between units is a register loaded at a
window edge and held for a whole window. We say that a value *is held in
window T* when it is the content during the three cycles of window ``T``. Loop
state (gain, baseline wander, phase, coefficients) is written ``X[T]``, the
value held in window ``T``. An update computed from values held in window ``T``
is held from window ``T + 1`` on, except for coefficients, whose updates are
visible from window ``T + 2`` (the visibility delay ``K``).

Start of operation
~~~~~~~~~~~~~~~~~~

Every stream of an index below 0 is zero: the transmit lines, their input
buffers and the FFE lines reset to zero, the estimates held in windows 0 to 3
are zero and the slicer runs on ``s = 0`` for the indices before 0, whose errors are never qualified. Loop
state and the sequencer move only at window edges that end a window, so
``state[0]`` is idle and every loop value held in window 0 is its reset
value. The gain is the one exception, since it loads ``GAIN_INIT`` at the
edge before window 0 (see Front-end loops).

``SKEW`` and ``CTRL.REF_PAIR`` must only be written while the sequencer is
idle. The data switch takes each pair's ``SKEW`` and alignment from the
window of the announcement.

Latency table
~~~~~~~~~~~~~

The table gives, for the symbol with index ``n`` (the ADC word ``adc(n)``), the
window in which each value is held.

.. list-table::
   :header-rows: 1

   * - Value
     - Held in window
     - Notes
   * - ``adc(n)``, transmit word ``t(n)`` into the line buffer
     - ``n``
     - Line age ``a`` in window ``T`` holds ``t(T - 2 - o_line[T] - a)``
       (see Line move)
   * - Canceller estimates ``ec(n)``, ``nx(n)``
     - ``n + 4``
     - Lanes read coefficients ``C[n]`` during window ``n``
   * - Residual and FFE input ``xf(n)``
     - ``n + 6``
     - Uses ``w[n + 4]`` and ``g[n + 5]``
   * - FFE output ``s(n)``
     - ``n + 8``
     - Lanes read ``F[n + 6]``
   * - Decision, error, qualify, ``v(n)``, rebuilt ``x(n)``
     - ``n + 9``
     - DFE taps read as ``B[n + 7]``
   * - PCS outputs of physical pair ``p``
     - ``n + 12 + d_p - a_p``
     - ``d_p`` is the pair's programmed ``SKEW``, ``a_p`` its alignment
   * - Phase and PGA codes
     - ``T``
     - The AFE applies them to ``adc(T + 4)``

Index ``n`` is decided in window ``n + 9``, and its cursor is ADC word
``n - 4`` (the FFE main tap). A phase step that the timing loop takes from
that decision reaches the ADC word 18 symbols after the cursor word, which
is under the 20-symbol limit of the architecture. The cursor word to PCS
output is ``16 + d_p - a_p`` symbols, 15 to 29.

Numeric formats
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - LSB weight
   * - ADC word ``adc``
     - 11
     - 1 ADC LSB
   * - Transmit word ``t``
     - 10
     - 1 TX LSB
   * - Echo head coefficient (taps 0 to 31), register
     - 18 + 8 guard
     - stated LSB = 1 EST per TX LSB, EST = 2^-15 ADC LSB
   * - Echo tail coefficient (taps 32 to 223), register
     - 12 + 8 guard
     - stated LSB = 2^2 EST per TX LSB (``k = 2``)
   * - NEXT coefficient, register
     - 14 + 8 guard
     - stated LSB = 2^2 EST per TX LSB
   * - Canceller estimate
     - 27
     - 1 EST
   * - FFE input ``xf``
     - 13
     - 1/8 ADC LSB at unity gain
   * - FFE coefficient, register
     - 14 + 8 guard
     - stated LSB = 2^-12
   * - FFE output, soft value ``s``
     - 14
     - 1 FFE input LSB, 1/8 ADC LSB at unity gain (one soft unit)
   * - DFE coefficient, register
     - 14 + 8 guard
     - stated LSB = 1/4 soft unit
   * - Error ``e``
     - 14
     - 1 soft unit
   * - Digital gain at the junction ``gf``
     - 20 unsigned
     - 2^-12
   * - Digital gain ``g`` (status, normalization)
     - 16 unsigned
     - 2^-8
   * - Phase code
     - 10 unsigned
     - 1/1024 UI

Every adapted coefficient register holds ``G = 8`` guard bits below its stated
width. The lanes read the stated bits, which is ``reg >> 8`` (floor). The LMS
engine works on the whole register.

Cancellers
----------

Tap ``j`` of a canceller sits in multiply lane ``j / 3`` (integer division),
slot ``j mod 3``. An echo canceller has ``ceil(224 / 3) = 75`` lanes with the
last slot of lane 74 unused. A NEXT canceller has 16 lanes.

The echo estimate of pair ``p`` is the exact sum

``E = sum_{j<32} h_j t_p(n-2-o_line[n]-j) + 2^2 sum_{32<=j<224} h_j t_p(n-2-o_line[n]-j)``

where ``h_j`` is the stated coefficient, ``o_line[n]`` is the line offset
held in window ``n`` and ``ec_p(n) = sat(E, 27)``. Tap ``j`` reads line age
``j`` (see Line move), so at nominal (``o_line = 0``) it meets ``t_p(n-2-j)``.
Lane 10 holds two head taps and one tail tap. The exact sum fits 33 bits, and no
intermediate sum may wrap.

NEXT canceller ``c = 3 p + i`` (``i = 0, 1, 2``) cancels in receive pair ``p``
the crosstalk of aggressor pair ``a``, the ``i``-th of the other three pairs in
ascending order (for pair 1 these are 0, 2 and 3). Its estimate is
``nx_c(n) = sat(2^2 sum_{j<48} m_j t_a(n-2-o_line[n]-j), 27)``.

The transmit delay line of each pair is held once in ``lor_afe_if`` with
``224 + 13 = 237`` ages behind an input buffer of four words, because the LMS
engine reads tap ``j``'s regressor at age ``j + 13``. The 13 is the error
latency of 9 windows plus the FFE main tap ``M = 4``, since the error of index
``n`` belongs to ADC word ``n - M``.

Summing junction and digital gain
---------------------------------

For pair ``p``, with the BLW estimate ``w_p`` in EST:

``r = adc(n) * 2^15 - ec_p(n) - nx_{3p}(n) - nx_{3p+1}(n) - nx_{3p+2}(n) - w_p``

which is exact in 30 bits. Then ``r4 = rnd(r, 11)`` (19 bits, four fractional
ADC bits) and

``xf(n) = sat(rnd(r4 * gf_p, 13), 13)``.

At unity gain (``gf = 4096``) one FFE input LSB is 1/8 ADC LSB. The three
fraction bits and the 12 fraction bits of ``gf`` are there because a 1 m cable
needs a gain near 0.16. With one ADC LSB per input LSB the rounding would
cost 7 dB of slicer SNR there, and with 8 fraction bits one gain step would
be more than 2 % of the signal.

FFE
---

``y(n) = sum_{k=0}^{15} f_k xf(n - k)`` with stated coefficients ``f_k``, exact
in 31 bits, and ``s(n) = sat(rnd(y, 12), 14)``.

Tap ``M = 4`` is the main tap and is fixed at 4096 (1.0), so the decision of
index ``n`` is taken on ADC word ``n - 4``. Tap 3 is the first precursor. On
the timing reference pair (``CTRL.REF_PAIR``) tap 3 is pinned at zero, so the
sampling phase is set by the timing loop alone on that pair. On the other three
pairs tap 3 adapts, so their FFEs can absorb a fractional skew between pairs.
With four precursor taps a pair that is sampled half a symbol late still
reaches the target, which two would not allow. Fixed and pinned taps are never
changed by the LMS engine. The register of tap 3 of the reference pair is held
at 0 from the first window whose configuration copy holds that
``CTRL.REF_PAIR``, so a pair that stops being the reference pair adapts its
tap 3 from 0, even after one window as the reference pair.

The RTL takes ``M`` from ``FfeMainTap`` in ``lor_pkg`` and the precursor from
``FfeMainTap - 1``, so ``M`` can be moved (from 1 to 15) by that one constant.
The regressor age of the cancellers and the transmit line depth follow from it,
while the latency table does not change.

.. _symbol-alignment:

Symbol alignment
~~~~~~~~~~~~~~~~

Every pair other than the reference pair can sit anywhere within its symbol
against the shared sampling phase. Near half a symbol off, two samples of
each pulse are of similar size, and the decision-directed FFE settles with
its cursor on the larger one even when the smaller one is the better cursor.
On the 1 m channel with the other pairs half a symbol behind, a pulse has
samples of 0.24 and 0.44 (relative units). With the cursor on 0.44 the next
symbol's 0.24 is a precursor that the FFE must cancel, which reaches 25 dB.
With the cursor on 0.24 the 0.44 is a postcursor that the DFE removes, which
reaches 49 dB. Each such pair therefore picks its alignment ``a_p`` (-1, 0
or +1, reset 0) during training. A move by ``delta`` (+1 or -1) changes the
pair's FFE and DFE and its deskew depth, so that the pair decides every
symbol ``delta`` indices later and the four output lanes stay aligned. The
reference pair always has ``a_p = 0``.

The first precursor shows the wrong alignment. With the cursor on the later,
larger sample the FFE cancels the next symbol's first sample with a negative
precursor (about -0.47 of the main tap in the example), and with the cursor
well ahead of the peak it collects the larger later sample with a positive
precursor above the main tap. On its better alignment a pair keeps the
precursor small.

The check
^^^^^^^^^

Let ``f`` and ``g`` be the stated values of FFE taps ``M - 1`` and ``M + 1``
of pair ``p`` held in window ``T`` (the values the lanes read, ``reg >> 8``),
and ``L = 256`` a sixteenth of the main tap. With the fields of
``ALIGN_CTRL`` held in window ``T``, the direction asked for is

* ``delta = -1`` when ``MINUS != 0``, ``f <= -L * MINUS``,
  ``f - g <= -L * MINUS`` and ``a_p > -1``,
* else ``delta = +1`` when ``PLUS != 0``, ``f >= L * PLUS`` and ``a_p < 1``,
* else none.

The condition on ``f - g`` keeps long cables from moving. On the 100 m channel
the pulse is broad, and the FFE sharpens it with a negative tap on each side
of the main tap. Pair 3 of seed 1 settles with ``f`` near -1,800 and ``g``
near -1,950, past ``-L * MINUS`` (-1,536 at reset) but not below its own
postcursor. A pair half a symbol off cancels the next symbol's sample alone,
so its postcursor tap stays small (``f`` near -2,000 and ``g`` near -60 on the
1 m channel). Such a 100 m pair gains little from a move, because the bounds
of its two alignments lie within about 1 dB, and it does not recover from one,
because the cleared precursors and the DFE start are far from what the new
alignment needs. Without the condition, pair 3 of seed 1 and pair 1 of seed 3
moved by -1 early in the NEXT state in the bit-exact model. About 40,000
windows later their error was still 14 to 21 dB above that of the pairs that
trained normally, and on seed 1 the start-up restarted at the end of the DFE
state. The +1 side needs no such condition, since a sharpening filter never
puts a precursor above the main tap.

The check of pair ``p`` is active in window ``T`` when ``ENABLE`` is set,
``p`` is not ``CTRL.REF_PAIR``, the reference loop has settled (below),
``LEVEL`` is 0 or ``MSE_p[T] < 2^LEVEL``, ``ALIGN_DONE`` is not held, ``T``
lies outside the block of a move or return of that pair, no return of the
pair is decided in window ``T``, and either

* the pair's return count ``z_p`` is 0 (see Return after a failed move) and
  ``state[T]`` is FFE (3) or NEXT (4), or
* ``z_p`` is 1, ``a_p[T] = 0``, ``state[T]`` is FFE, NEXT or DFE (3 to 5)
  and ``MSE_p[T] < 2^R_retry`` (the retry, see Return after a failed move).

A dwell counter ``k_p`` (16 bits, reset 0) counts the consecutive
active windows that ask for a direction:

* in a window that is not active or asks for none, ``k_p[T+1] = 0``;
* when ``k_p[T] + 1 >= 2^DWELL``, the pair moves by the ``delta`` of window
  ``T`` and ``k_p[T+1] = 0``. Window ``T`` is the decision window ``T_d``;
* otherwise ``k_p[T+1] = k_p[T] + 1``.

A ``DWELL`` of 0 decides in the first window that asks. The two levels and
the dwell give the hysteresis. A move by -1 leaves 0 in tap ``M - 1``, and a
move by +1 leaves the old tap ``M - 2`` there, so the check asks again only
once the LMS engine has driven the precursor past a level once more.

``ENABLE`` resets to 1, since real pairs can differ in delay by any fraction
of a symbol and the receiver must find the better alignment without
software.

The MSE condition lets the pair train on its present alignment first. Right
after a move by -1 the gain loop raises the gain faster than DFE tap 1 can
follow, and while the error is still large the slicer then falls back to the
old alignment. In the double-precision model on the 1 m channel, before DFE
tap 1 followed the gain (see The move), one of three pairs moved at an MSE of
about 40 dB (10,000 soft units squared) slid back that way, while all three
held their new alignment when moved under the reset level of 2^10 (30 dB).
The wait costs little. In the bit-exact model on the 1 m half-skew channels
of seeds 1 to 3, ``LEVEL`` 0 moves the pairs right after the settle time,
30,000 to 43,000 windows before they reach the reset level. They hold the
move and end 0.5 to 0.9 dB better in data mode on seeds 1 and 3 and 0.5 to
2.5 dB worse on seed 2 (``dv/targets/README.rst``, Retry after a return).

The reference loop has settled in window ``T`` when

* in the master role, ``STATUS.PHASE_ACQUIRED`` is held in window ``T``;
* in the slave role, the timing loop is released from its hold in window
  ``T``, ``STATUS.FREQ_LOCKED`` is held in window ``T`` and the settle counter
  ``u[T] >= 256 * SETTLE``. The counter (16 bits, saturating, reset 0) counts
  up in every window in which the timing loop is enabled, released and
  ``FREQ_LOCKED`` is held.

A loop without gears counts as frequency-locked from its release, so with
gears off the settle time runs from the release.

The move
^^^^^^^^

A move decided in window ``T_d`` acts at the edge that ends window
``T_d + 2``, so the lanes read the moved registers from window
``X = T_d + 3`` on and ``a_p`` held from window ``X`` is the new value. With
``c_k`` the full FFE registers and ``b_k`` the full DFE registers of the pair
at that edge (after every write-back that lands there), the pair's registers
from window ``X`` are:

.. list-table::
   :header-rows: 1

   * - ``delta``
     - FFE tap ``k`` (``k != M``)
     - DFE tap ``k``
   * - +1
     - ``c_{k-1}`` for ``k >= 1``, 0 for ``k = 0``
     - ``b_k`` (unchanged)
   * - -1
     - 0 for ``k < M``, ``c_{k+1}`` for ``M < k < 15``, 0 for ``k = 15``
     - ``2048 << 8`` for ``k = 1``, ``b_{k-1}`` for ``k >= 2``

The main tap keeps its 4096. A move by +1 delays the whole filter by one
index, so tap ``M + 1`` takes the old main value (1.0), the old first
precursor is dropped and the DFE needs no change. A move by -1 cannot advance
the filter the same way, because the old main value would have to land in
tap ``M - 1`` and the old first postcursor on the fixed main tap. The old
precursors only served the old cursor, so they are cleared. The old cursor
becomes the first postcursor, so DFE tap 1 takes the training level (2048
stated, 512 soft units) and the other DFE taps move one place along. Without
that DFE start the slicer decides on the larger old cursor sample and the
pair slides back. We tried keeping the old main value in tap ``M - 1``
instead. In the double-precision model the pair then holds the new
alignment, but the FFE takes far longer than the training phases to bring
that tap down, and the error stayed near 33 dB. A move never touches the cancellers or the other pairs.

Around the move the pair is handled as at a realignment:

* ``Q_p[T]`` is low in the 29 windows ``T_d + 1`` to ``T_d + 29``. This skips
  the pair's updates whose write-back lands at or after the move edge, and
  every error of an index whose FFE output or DFE history straddles the move
  (index ``X + 18``, held in window ``X + 27``, is the first qualified
  again). The other pairs are not affected.
* A coefficient window write to an FFE or DFE tap of the pair whose slot
  falls in window ``T_d + 1`` or ``T_d + 2`` is carried to the same slot of
  the next round. Writes to the cancellers and to the other pairs are served
  in their first slot, because the move does not touch those registers. Reads
  are served as usual, so a read in window ``T_d + 2`` returns the register
  before the move.
* The MSE average and the impulse counter of the pair skip the errors held in
  its block windows.
* The output side realigns the pair's FIFO to the new depth (see Output side).
  A symbol of that lane may therefore repeat or be skipped at the PCS, which
  carries no data in training.

A check of another pair can decide during the block, since every move and
every return changes only its own pair's registers. For example, pair 1
decides in window ``T_d`` and pair 2 in ``T_d + 4``, and software writes FFE
tap 7 of both pairs with slots in ``T_d + 1``. The write to pair 2 is served
in that slot. The write to pair 1 is carried to ``T_d + 5``, where the move
of pair 2 lets it pass, so it waits one round and no more.

After a move by -1 the main tap sees the smaller of the two pulse samples, so
the gain loop raises the pair's gain, by 1.2 to 1.8 times within about 150
windows on the 1 m channel. DFE tap 1 must cancel the old, larger cursor at
the new gain, but its LMS step is about ten times slower than the gain loop.
Tap 1 therefore follows the gain in eighths for a while after the move. Each
pair ``p`` has a follow counter ``h_p`` (12 bits, reset 0) and a gain
reference ``r_p`` (16 bits, reset 0), with ``g_p`` the 16-bit gain
``G >> 8`` (``GAIN_p``) held in the window:

* at the move edge of a move by -1 (the edge that ends window ``X - 1``),
  ``h_p[X] = 4095`` and ``r_p[X] = g_p[X - 1]``, the gain held in the
  window before, which equals ``g_p[X]`` because ``Q_p`` is low in the
  block. A move by +1 leaves ``h_p`` and ``r_p`` as they are;
* otherwise ``h_p[T + 1] = h_p[T] - 1`` while ``h_p[T] > 0``;
* in a window ``T`` with ``T mod 4 = 0`` (the read window of DFE tap 1 of
  every pair, see Slot table), ``h_p[T] > 0``, ``state[T]`` at most DFE (5)
  and ``GROUP_DFE.FREEZE`` clear, let ``d = r_p[T] >> 3``. When ``d > 0`` and
  ``g_p[T] >= r_p[T] + d``, the write-back of DFE tap 1 of pair ``p`` from
  window ``T`` carries ``w + (w >> 3)`` and ``r_p[T + 1] = r_p[T] + d``.
  When ``d > 0`` and ``g_p[T] <= r_p[T] - d``, it carries ``w - (w >> 3)`` and
  ``r_p[T + 1] = r_p[T] - d``. Otherwise nothing changes.

``w`` is the full 22-bit register that the write-back would carry without
the rule: the engine's updated value, or the register read in window ``T``
when the engine does not update the tap (``Q_p`` low, group off). The shifts
are arithmetic (they floor), and the result saturates to the register's
range. The write lands at the usual edge, so the lanes read it from window
``T + 2``. A follow write-back read in window ``T_d + 2`` of a move by -1 of
the same pair is dropped, so the move's registers stand. A coefficient window
write that owns the slot wins, and ``r_p`` still steps. The restart clear
round wins as well. A start-up restart clears
``h_p`` at the edge that ends the restart window ``W``, like ``a_p``, so no
scaling falls into the clear round. ``r_p`` is only read while ``h_p > 0``.

The rule needs per pair a 12-bit counter, a 16-bit register, two adders and
two comparators for ``r_p +/- d``, and an adder with a mux on DFE tap 1's
write-back path. It acts only in the 4,095 windows after a move by -1, so a
run without such a move is unchanged. The rule stops before export, because
from there the DFE taps are the partner's precoder and must not change. A
reference that steps by its own eighth follows the gain to within one step
(12.5 %), and the LMS update of tap 1 takes the rest. We did not scale the
tap by the ratio of the gains, which needs a divider, nor change the gain or
the taps once at the move by a fixed factor, which let the gain run down to 0
in short start-ups (``dv/targets/README.rst``, A rising gain after a move by
-1). With the rule the reduced ``pair_skew_link`` start-up holds every pair
at 7 of 7 start windows (3 of 7 without it), and the 1 m half-skew runs of
seeds 1 to 3 pass their bounds.

Return after a failed move
^^^^^^^^^^^^^^^^^^^^^^^^^^

A move by -1 can still fail, mostly when the pair moved with a large error
(``LEVEL`` 0). Either the pair slides back, so that its slicer decides on the
old cursor again and its lane would be a symbol late while ``ALIGN`` reads
-1, or it stalls on the new alignment with an error that does not come down.
By the time either shows, the pair's FFE and DFE have adapted for hundreds
of windows on decisions that fit neither alignment. Setting only the deskew
depth back would leave the pair on those taps, and it would recover very
slowly. So the pair keeps copies of the registers that the move drops, and a
failed move returns it to its old alignment with those copies. The other taps
keep what the LMS engine has learned since the move, shifted back by one
place, and the pair goes on training on its old alignment.

At the move edge of every move by -1 of pair ``p`` the pair saves copies
``s_k`` of the full registers that the move drops: FFE taps 0 to ``M - 1``
(the precursors), FFE tap ``M + 1`` and DFE tap 24. Each copy is the register
as it stands at that edge after every write-back that lands there, which is
the value the move reads as ``c_k`` or ``b_k``. Only a return reads the
copies. They need no reset or clear, because ``a_p`` reaches -1 only through
a move by -1 that lands, and that move writes them.

Let ``b_p`` be the stated value of DFE tap 1 of pair ``p`` held in window
``T`` (``reg >> 8``). The stall test uses two constants, the wait
``G_stall = 512`` windows (``AlignStallWindows`` in ``lor_pkg``) and the MSE
level ``2^S_stall`` with ``S_stall = 17`` (``AlignStallMseShift``), which is
half of the training level squared (``512^2 / 2``). The move of pair
``p`` has failed in window ``T`` when

* ``a_p[T] = -1``,
* ``state[T]`` is FFE, NEXT or DFE (3 to 5) and ``ALIGN_DONE`` is not held
  in window ``T``,
* ``T`` lies outside the block of a move or return of that pair,
* and either ``b_p < 1792``, the training level less an eighth (slide-back),
  or ``0 < h_p[T] <= 4095 - G_stall`` and ``MSE_p[T] >= 2^S_stall`` (stall).

Window ``T`` is then the return window ``T_r``. On the new alignment DFE tap 1
cancels the old cursor, which is the larger sample, so it starts at the
training level (2048 stated) and grows with the gain. A pair that slides back
drives the tap towards its old small value. The slide-back can come more than
a thousand windows after the move, and the precursor of such a pair grows
back slowly, so we watch tap 1 rather than wait for the check. A pair that
stalls keeps tap 1 above 1792, and only its error shows the failure. The
follow counter ``h_p`` reads 4095 from the move edge on and counts down by
one a window, so the stall test runs from ``G_stall`` windows after the move
until the gain following ends. The wait keeps the test off while the pair
is still settling after the move, when its error is large anyway.

The return is handled exactly as a move with ``delta = +1`` in its timing. It
acts at the edge that ends window ``T_r + 2``, the lanes read the returned
registers from window ``X = T_r + 3`` on, and ``a_p`` held from window ``X``
is 0. The qualify block (``T_r + 1`` to ``T_r + 29``), the carry of the pair's
FFE and DFE window writes whose slots fall in ``T_r + 1`` or ``T_r + 2``, the
skip of the MSE average and the impulse counter and the realignment of the
output FIFO are those of The move with ``T_d = T_r``. A read in window
``T_r + 2`` returns the register before the return. With ``c_k`` the full FFE
registers and ``b_k`` the full DFE registers of the pair at the return edge
(after every write-back that lands there), the pair's registers from window
``X`` are:

.. list-table::
   :header-rows: 1

   * - Event
     - FFE tap ``k`` (``k != M``)
     - DFE tap ``k``
   * - Return
     - ``s_k`` for ``k < M`` and ``k = M + 1``, ``c_{k-1}`` for ``k >= M + 2``
     - ``b_{k+1}`` for ``k <= 23``, ``s_24`` for ``k = 24``

The main tap keeps its 4096. On registers that did not adapt between the
move and the return, the return is the exact inverse of the move by -1. It
drops the taps that only the new alignment used (the new precursors, FFE tap
15 and DFE tap 1, which cancelled the old cursor), and every tap that the
two alignments share goes back one place with its updates. Note that a
window write that lands on a saved tap between the two edges is lost,
because the return restores the older copy.

A return sets ``h_p[T_r + 1] = 0`` (in place of the count-down), which ends
the gain following, ``k_p[T_r + 1] = 0`` and the pair's return count
``z_p[T_r + 1] = min(z_p[T_r] + 1, 2)`` (2 bits, reset 0). The check of the pair is not active in
window ``T_r``, so it decides no move there. In window ``T_r`` itself the
follow rule still acts on ``h_p[T_r]``, and its write-back lands at the edge
that ends ``T_r + 1``, before the return edge. The block keeps a second
return from being decided in ``T_r + 1`` and ``T_r + 2``, where ``a_p`` still
reads -1, and it keeps the return edge away from every move edge of the
same pair.

A failed move leaves the pair on the alignment that the check moved it off,
and on a channel like the 1 m example that alignment cannot carry data. With
the cursor on the larger sample the smaller one is a precursor of 0.55 of
the cursor, and the four precursor taps leave about ``0.55^5`` of it, an MSE
floor near 600. So a pair that has returned once is moved again, once, after
it has trained on its old alignment. With ``z_p = 1`` and ``a_p = 0`` the
check of the pair waits for ``MSE_p < 2^R_retry`` with ``R_retry = 12``
(``AlignRetryMseShift`` in ``lor_pkg``), an error of an eighth of the
training level, and stays open through the DFE state, because a return often
comes late in the NEXT state or in the DFE state. The copies bring back the
precursor that asked for the move, so the check asks for -1 again as soon as
the error allows. The retry is decided by the check like any move, and so it
is a move by -1 with its own copies, gain following, stall and slide-back
tests and, should it fail as well, its own return, after which ``z_p = 2``
keeps the check of the pair off until a start-up restart. (A precursor past
the ``PLUS`` level would make it a move by +1, which has no return.) A pair
that returns too late to reach ``2^R_retry`` before the DFE state ends
exports on its old alignment. The DFE state does not wait for it, because
nothing bounds how long its error takes to come down. The export check then
restarts the start-up when its error is above ``MSE_THRESH_DATA``. The failures come from moving while the error is
still large (``LEVEL`` 0 or a high ``LEVEL``). The level lies well above the
floor of the old alignment. On the two-sample stimulus with faster canceller
steps every one of the 30 returned pairs of seeds 1 to 24 reached it in the
DFE state and its retry held, while with the stimulus's own steps the short
start-up brings only 1 of 42 returned pairs under it before export
(``dv/targets/README.rst``, Retry after a return). A ``LEVEL`` under 12 applies to the retry as well.
The single retry bounds the moves of a pair in the DFE state to one, which
bounds the wait of the DFE state below. A move by +1 has no return,
since it delays the whole trained filter and the pair decides as it did
before.

Per pair the return needs the copies (5 FFE and 1 DFE registers of 22 bits),
the comparator on the stated tap 1, the MSE comparators of the stall test and
the retry and the compare on ``h_p``, the count ``z_p``, a term in the
next-state logic of ``a_p``, ``h_p`` and ``k_p``, and the return's inputs on
the register muxes of the FFE and DFE. A run without a move by -1 never has
``a_p = -1``, so it is unchanged.

Final choice, restart and retrain
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The alignment is *quiet* in window ``T`` when no move or return of any pair
is decided in window ``T`` or in flight in it (a move decided in ``T_d`` is
in flight in windows ``T_d + 1`` and ``T_d + 2``, and a return decided in
``T_r`` in windows ``T_r + 1`` and ``T_r + 2``) and ``h_p[T] = 0`` for every
pair. A pair *waits for a retry* in window ``T`` when ``z_p[T] = 1`` and
``a_p[T] = 0``. The quiet alignment has nothing to do with the quiet state
of the sequencer.

``STATUS.ALIGN_DONE`` is held in window ``T + 1`` when it is held in window
``T``, or when ``state[T]`` is from DFE to refresh (5 to 9), the alignment
is quiet in window ``T`` and either ``state[T]`` is export or later (6 to 9)
or no pair waits for a retry. After a move by -1 it therefore waits in the
DFE state until 4,095 windows after the move or until a return has cleared
``h_p``, so that a pair whose move fails early in the DFE state still
returns first, and a returned pair keeps the check open until its retry or
the end of the DFE state. Without a move by -1 the wait never applies.

The DFE state waits for the alignment as well. It ends, by either rule of
the sequencer, only at the edge that ends a window in which the alignment is
quiet (see Sequencer), so every move and return of the start-up lands in the
DFE state at the latest, and DFE tap 1 has stopped following the gain.
Export therefore begins with the DFE taps and ``ALIGN`` that the data switch
and the partner's precoder will use. A move by -1 decided in window ``T``
keeps the alignment from being quiet until window ``T + 4098``, when its
gain following has run out, and a return decided in that window (a
slide-back needs no gain following) until ``T + 4101``. A move in the DFE
state is a retry, and every pair has at most one, so the wait is bounded.
The longest chain we found by hand is a move by -1 of one pair in the last
NEXT window followed by three retries one after another (that pair's own and
those of the two other pairs that returned earlier), each with a return at
the end of its gain following. A DFE state of ``DURATION_DFE`` 1 then lasts
about ``4 * 4,101`` windows, some 16,400.

No check and no return is active once ``ALIGN_DONE`` is held, so ``ALIGN``
is final while ``ALIGN_DONE`` reads 1. ``ALIGN_DONE`` reads 1 from the first
export window at the latest, or from the window after it when a pair still
waits for a retry at the end of the DFE state (that window can already be a
data window). No check and no return is active in export either, so
``ALIGN`` does not change from the first export window on. A retrain keeps
``a_p``, ``z_p``, ``ALIGN_DONE`` and the coefficients, because the equalizer
is already on its alignment.

A start-up restart clears ``a_p``, ``k_p``, ``h_p``, ``z_p``, ``u`` and
``ALIGN_DONE`` at the edge that ends the restart window ``W``, so they read
their reset values from window ``W + 1``. The coefficients are not moved back, since the clear round
zeroes them. A move or return whose edge is the end of ``W`` or later
(decided in ``W - 2`` or later) is dropped, but its block and its carry
still apply. A move needs the FFE, NEXT or (a retry) DFE state and a return
the FFE, NEXT or DFE state, and the FFE state begins at least 20 windows after
``W`` (the 19 windows of the AGC state after a restart and one echo window),
so neither falls into the clear round.

Slicer
------

The slicer mode of pair ``p`` for index ``n`` follows the sequencer state held
in window ``n + 8``: residual in idle, AGC and echo, training from the FFE
phase to export, and data in the data state for ``n >= n_p`` (see
:ref:`data-switch`), training before that.

Residual mode:
  ``z = s``, decision 0, ``e = s``, ``v = 0``, ``x = 0``, soft output ``s``.

Training mode (PAM-2 with the DFE):
  ``P = sum_{k=1}^{24} b_k a(n - k)`` with stated taps ``b_k`` (quarter soft
  units) and past decisions ``a = +1`` or ``-1``, exact in 19 bits.
  ``z = s - rnd(P, 2)`` (17 bits). ``a(n) = +1`` when
  ``z >= 0``, else ``-1``. ``e = sat(z - 512 a(n), 14)``, ``v = 512 a(n)``,
  ``x = v``, decision ``8 a(n)`` in level units, soft output ``sat(z, 14)``.

Data mode (PAM-16 modulo slicer, DFE feedback off):
  ``sr`` is bits 10 to 0 of ``s`` read as a signed 11-bit number, which is
  ``s`` reduced modulo 2048 into ``[-1024, 1024)``. The decision is
  ``d = 128 floor(sr / 128) + 64``, one of the sixteen odd multiples of 64 from
  -960 to 960. ``e = sr - d``, ``v = s - sr + d`` (the unreduced decision),
  decision ``d / 64`` in level units, soft output ``sr``.

  The channel-input symbol is rebuilt from the frozen taps:
  ``x(n) = sat(v(n) - rnd(sum_{k=1}^{24} b_k x(n - k), 11), 14)``, with the
  sum exact in 32 bits. The partner's precoder uses the exported taps in the
  same form. The history
  of ``x`` is the history of ``v`` before the switch. Decision history ``a``
  stops changing in data mode.

The DFE reads its taps as ``B[n + 7]``. The decision history is set to all
``+1`` in every residual-mode slicing window, shifts in training and holds in
data mode, so ``a(n-k)`` before the first training index is ``+1``. The
history of ``x`` takes the ``x`` of every index (0 in residual mode). Quiet
and refresh keep each pair in the mode it had, and a pair whose switch index
has not been reached yet still switches at it.

Level units are the PAM-16 levels ``-15 .. 15`` (odd), so one level unit is 64
soft units. PAM-2 training uses +8 and -8.

The DFE taps carry two fraction bits because they also go to the partner's
precoder. With taps in whole soft units each of the 24 taps settles up to one
unit off, which on a 1 m cable cost the bit-exact model about 8 dB of data-mode
slicer SNR against the double-precision model.

Qualify
~~~~~~~

The slicer sets its own qualify for index ``n`` when the index is valid
(``n >= 0``), the pair is in training or data mode or in residual mode during
the echo state, the error is no impulse and ``n`` lies outside the pair's own
switch window. An impulse is an error with ``|e| >= IMPULSE.THRESHOLD`` in
training or data mode (a threshold of 0 disables the test). Residual-mode
errors are never impulses, because there the error is the whole residual. The effective qualify
``Q_p[T]`` that every consumer uses in window ``T`` is that bit for index
``T - 9``, and the clip block of the pair is zero, and the sequencer is not in
quiet or refresh, and ``T`` lies outside the block of a realignment (see
Adaptation around a realignment) and outside the block of an alignment move
or return of the pair (see :ref:`symbol-alignment`).

The clip block is a counter per pair: ``cb[T+1] = 24 + CLIP.HOLD`` when
``adc(T)`` is -1024 or 1023, else ``max(cb[T] - 1, 0)``. A clipped word sits
in every FFE window whose error arrives within the next 24 windows, so the
counter covers all of them plus the programmed hold.

An impulse also increments the pair's impulse counter (16 bits, saturating)
while the monitor runs (AGC to data).

LMS engine
----------

In window ``T`` the engine updates every tap whose round phase is
``T mod 4``, using the error of index ``T - 9`` that the slicer holds in that
window. The updated values are visible to the lanes from window ``T + 2``.
An update is skipped whole when its group is disabled or when ``Q_p[T]`` is low
for the pair whose error it uses, so a tap is either updated or untouched.

Update equations, with ``e = e_p(T - 9)``, ``mu`` and ``lambda`` the group's
shifts and ``c`` the full register:

.. list-table::
   :header-rows: 1

   * - Group
     - Regressor
     - New register
   * - Echo tap ``j`` of pair ``p``
     - ``t_p(T - 15 - o_line[T] - j)``
     - ``c + rs(e t, mu_p) - L(c)``
   * - NEXT tap ``j``, victim ``p``, aggressor ``a``
     - ``t_a(T - 15 - o_line[T] - j)``
     - ``c + rs(e t, mu_p) - L(c)``
   * - FFE tap ``k`` of pair ``p``
     - ``xf_p(T - 9 - k)``
     - ``c - rs(e xf, mu) - L(c)``
   * - DFE tap ``k`` of pair ``p``
     - ``a_p(T - 9 - k)``
     - ``c + rs(4 e a, mu) - L(c)``

Every step rounds halves away from zero, because the +/-256 training words put
``e t / 2^mu_p`` on exact halves once ``mu_p >= 9``, and rounding those halves
up would push every tap up whatever the sign of its gradient.

``L(c) = tz(c, lambda)`` when ``lambda > 0`` and 0 when ``lambda = 0``. The
result is saturated to the register width (stated width plus 8). A canceller
regressor is line age ``j + 13`` held in window ``T``. The echo head
and tail are separate groups with their own ``mu`` and ``lambda``. The DFE
regressor enters as ``4 a``, so an update moves a tap by
``e a 2^-(8 + mu)`` soft units before rounding.

The DFE regressor is entry ``k`` of the decision history as the slicer holds
it for index ``T - 9`` (all +1 for an index sliced in residual mode). That equals ``a_p(T - 9 - k)`` while every index in
between was sliced in training. After data mode the history is held, so a DFE
that adapts again after a retrain uses the held entries.

The canceller steps are normalized by the digital gain of the victim pair
``p``, the pair whose error the update uses. With ``g_p`` the gain held in the
read window, ``x_p = msb(g_p) - 8`` where ``msb`` is the index of the leading
one (``x_p = -8`` for ``g_p = 0``), and

``mu_p = min(max(mu + x_p, 0), 31)``.

At unity gain (``g = 256``) ``mu_p`` equals ``mu``, and a gain of 700 gives
``mu + 1``. We do this because the canceller sees its own error through the
gain, so without it a high-gain pair would adapt its echo and NEXT taps much
faster than a low-gain one. The FFE and DFE use ``mu`` as programmed.

Slot table
~~~~~~~~~~

There are 128 multiply lanes and 8 add-only DFE lanes. A lane serves 12 taps
per round, one per cycle, and reads a tap in the cycle (slot) in which the
tap's multiply lane reads it.

For pair ``p`` the taps of slot class ``s`` are listed in this order: the echo
taps ``j`` with ``j mod 3 = s`` ascending (75, 75 and 74 taps), then the FFE
taps of class ``s`` ascending. The FFE classes are taps 0 to 4 (class 0),
5 to 9 (class 1) and 10 to 15 (class 2), so each class has 80 taps in all. The
tap at position ``u`` of the list goes to pair lane ``u / 4`` in round phase
``u mod 4``, and pair lane ``l`` is engine lane ``20 p + l``. Echo tap ``j``
therefore sits at ``u = j / 3`` and FFE tap ``k`` of class ``c`` at
``u = E_c + k - 5 c``, with ``E_c`` the echo class size.

NEXT canceller ``c`` uses engine lanes ``80 + 4 c`` to ``83 + 4 c``. Its tap
``j`` sits at ``u = j / 3``, lane ``u / 4``, phase ``u mod 4``, slot
``j mod 3``.

DFE tap ``k`` (1 to 24) of pair ``p`` has ``v = 24 p + k - 1``. It uses DFE
lane ``v / 12`` in round cycle ``v mod 12``, which is phase
``(v mod 12) / 3`` and slot ``v mod 3``.

Update ports
~~~~~~~~~~~~

The owning unit presents, for every engine lane it serves, the full register of
the tap that the lane handles in the current cycle, sign-extended to 26 bits.
A lane position that holds no tap (echo lane 74 slot 2) reads 0 and ignores
writes. The engine decides an update from the group enable, ``mu``,
``lambda``, ``Q``, the gain ``g_p`` and ``CTRL.REF_PAIR`` held in the read
window ``T``, and makes no update in cycles outside a window.
The engine returns one write word and a write enable per lane three cycles
later, which is the same slot one window later. The owner writes the tap that
it presented three cycles before, so the write lands at the edge ending slot
``s`` of window ``T + 1`` and the lane reads the new value from window
``T + 2``.

Restart clear
~~~~~~~~~~~~~

A start-up restart clears every coefficient through the normal write-back, so
the owners need no clear input. The sequencer marks the restart in one window
``W``, the first window of the AGC state after the restart. The clear round is
the four windows ``R`` to ``R + 3``, where ``R`` is the first window after
``W + 3`` with ``R mod 4 = 0``. In window ``T`` of the clear round every tap of
round phase ``T mod 4`` has its write-back replaced by 0, whatever its group
enable, ``Q`` and step. The writes land at the usual edge, so every
coefficient reads 0 from window ``R + 5`` on. The FFE main tap and the
pinned precursor of the reference pair are not written. A coefficient window
write still owns its slot during the clear round (see :ref:`coef-window`).

.. _coef-window:

Coefficient window
------------------

Software reads and writes every adapted coefficient through one word per tap
at APB addresses 0x8000 to 0xFFFC. ``lor_csr`` forwards each access to
``lor_lms`` as a request, and the engine serves it in the tap's own update
slot: a read takes the word the lane reads there, and a write replaces the
write-back of that slot. The window therefore needs no second port on any
coefficient register and can never race the engine.

Addresses
~~~~~~~~~

The request carries the word index ``PADDR[14:2]``, so 0x8000 is index 0.

.. list-table::
   :header-rows: 1

   * - Block
     - Byte address
     - Valid taps
   * - Echo, physical pair ``p``, tap ``j``
     - ``0x8000 + 0x400 p + 4 j``
     - ``j < 224`` (32 reduced)
   * - NEXT canceller ``c``, tap ``j``
     - ``0x9000 + 0x100 c + 4 j``
     - ``c < 12``, ``j < 48`` (12 reduced)
   * - FFE, physical pair ``p``, tap ``k``
     - ``0xA000 + 0x40 p + 4 k``
     - ``k < 16``
   * - DFE, logical lane ``i``, tap ``k``
     - ``0xA100 + 0x80 i + 4 (k - 1)``
     - ``1 <= k <= 24``

The DFE block is addressed by logical lane, because the exported taps go to the
link partner per lane. Lane ``i`` reaches the taps of physical pair
``PAIR_MAP.LANE_i``, with ``PAIR_MAP`` taken as Handshake below gives.
Polarity does not change a DFE tap. Every other address in the window is
unmapped.

A word is the full register, stated width plus 8 guard bits, sign-extended to
32 bits. A write stores the low ``w + 8`` bits of ``PWDATA`` for a block of
stated width ``w`` and ignores the rest. For example, writing 0x00080000 to an
echo tail tap stores the 20-bit value 0x80000, which reads back as 0xFFF80000.

Handshake
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``csr_lms_coef_req.req``
     - to ``lor_lms``
     - Request, held with its fields up to the cycle of ``done``
   * - ``csr_lms_coef_req.write``
     - to ``lor_lms``
     - 1 for a write
   * - ``csr_lms_coef_req.ref_pair``
     - to ``lor_lms``
     - ``CTRL.REF_PAIR`` of the register, not of the configuration copy
   * - ``csr_lms_coef_req.index``
     - to ``lor_lms``
     - Word index ``PADDR[14:2]``
   * - ``csr_lms_coef_req.wdata``
     - to ``lor_lms``
     - ``PWDATA``
   * - ``lms_csr_coef_rsp.done``
     - to ``lor_csr``
     - High for exactly one cycle, the last cycle of the transfer
   * - ``lms_csr_coef_rsp.err``
     - to ``lor_csr``
     - With ``done``, answer ``PSLVERR``
   * - ``lms_csr_coef_rsp.rdata``
     - to ``lor_csr``
     - With ``done``, the read word

``lor_csr`` holds ``pready_o`` low until ``done`` and completes the transfer
in that cycle. A request is taken in cycle ``A``, the first cycle with ``req``
high after reset or after the cycle of the previous ``done``. Index, data,
direction and ``CTRL.REF_PAIR`` are taken from the request and the registers
in cycle ``A``, and ``PAIR_MAP`` from the configuration copy held in the
window of cycle ``A``. The engine decodes the request in the two cycles that
follow.

The tap's slot comes up in cycle ``M``, the first cycle from ``A + 3`` on that
lies in a window and whose round cycle (``3 (T mod 4) + slot``) is the tap's
round cycle from the slot table. For a canceller tap ``j`` that round cycle is
``j mod 12``. ``M`` is at most ``A + 14``.

.. list-table::
   :header-rows: 1

   * - Access
     - ``done`` in cycle
     - Latest
   * - Read
     - ``M + 2``
     - ``A + 16``
   * - Write
     - ``M + 3``
     - ``A + 17``
   * - Refused write
     - ``A + 2``
     - ``A + 2``

A write passes over its slot when the slot lies next to an event that
concerns its tap, and its cycle ``M`` is then the same slot one round later.
An event passes over only the taps whose registers it concerns:

.. list-table::
   :header-rows: 1

   * - Event
     - Taps passed over
     - Windows
   * - Realignment in the master role, shift window ``S``
     - Every echo and NEXT tap
     - ``S - 2`` and ``S - 1``
   * - Alignment move of physical pair ``p``, decided in ``T_d``
     - The FFE and DFE taps of pair ``p``
     - ``T_d + 1`` and ``T_d + 2``
   * - Return of physical pair ``p`` after a failed move, decided in ``T_r``
     - The FFE and DFE taps of pair ``p``
     - ``T_r + 1`` and ``T_r + 2``

A write that waits ends by ``A + 29``. It never waits twice, because
realignments are at least 19 windows apart and two moves or returns of one
pair at least 30 (neither a check nor a return of the pair is active in the
29 windows of a move's or a return's block). An event of another kind or of
another pair may fall on the later slot and passes the write by. Reads are
served in the first slot as usual. Adaptation around a realignment and Symbol
alignment give the reasons for these events.

Reads
~~~~~

A read returns, in one piece, the full register that the owner presents to
the tap's lane in cycle ``M``. That is the coefficient held in the window of
``M``, with every update read up to two windows earlier already applied.
The FFE main tap reads as 0x00100000 (1.0) and the pinned precursor of the
reference pair reads 0.

A burst read of a block is not a snapshot while the block's group adapts. Each
word comes from the window of its own cycle ``M``, and a group's taps are
updated every round, so two words of one burst may straddle an update. Every
read whose cycle ``A`` falls in or after the first window in which the group
is disabled returns its final value, because the last update read before that
window has landed by its end and no later update is made. Software freezes a
canceller or the FFE with its ``FREEZE`` bit to take a consistent copy. The
DFE is frozen in export and data, so a DFE burst started after
``STATUS.EXPORT_READY`` has been read as 1 is a consistent snapshot for as
long as the state stays in export or data.

Writes
~~~~~~

A write owns the write-back of its slot. The engine drops the update it read
for the tap in cycle ``M`` and drives the write word with the write enable on
the tap's update port in cycle ``M + 3``, so the owner stores it at the edge
ending that cycle, exactly where the update would have landed. This holds
whatever the group enable, ``FREEZE``, ``Q``, the quiet state or the restart
clear, so a write is never lost to a skipped update. No update of the same tap
can be in flight at ``M``, because the tap's previous update was read at
``M - 12`` and landed at ``M - 9``. The next update of the tap, read in
``M + 12``, starts from the written value.

A write to the FFE main tap of any pair, or to the pinned precursor of the
reference pair, is refused with ``PSLVERR`` and has no effect, because these taps have no
adapted register.

Errors and reset
~~~~~~~~~~~~~~~~

A refused write ends with ``PSLVERR`` and changes nothing. ``lor_csr`` answers
an access to an unmapped address with ``PSLVERR`` itself and sends no request.
Should an unmapped index reach the engine, it ends like a refused write. While ``STATUS.DP_READY`` is low, ``lor_csr`` answers every
window access with ``PSLVERR`` itself and sends no request. When the datapath
reset is asserted with a request outstanding, ``lor_lms`` forgets it, so
``lor_csr`` ends that transfer with ``PSLVERR`` once ``DP_READY`` is low.

Timing loop
-----------

The detector runs on the reference pair ``r`` only. It holds the first
precursor of the FFE output at a programmed fraction of the cursor, because
the best sampling phase with a DFE lies where that precursor has only just
started to rise. The previous error ``e_r(n - 1)`` carries the precursor of
symbol ``n`` and none of the postcursors that the DFE removes, so we correlate
it with the sign of the current symbol. With ``n = T - 9``:

``ted[T] = 2^7 TED_CTRL.TARGET - 2^9 sg(x_r(n)) e_r(n - 1)``

when index ``n`` of pair ``r`` is sliced in residual or training mode, where
``sg(x)`` is +1 for ``x >= 0`` and -1 otherwise, and ``x`` is the training
decision ``512 a`` or 0 in residual mode. When index ``n`` is sliced in data
mode, the slicer's unreduced decision ``v_r(n)`` takes the place of the
symbol:

``ted[T] = 2^7 TED_CTRL.TARGET - rs(3 v_r(n) e_r(n - 1), 2)``.

Both forms use the ``CTRL.REF_PAIR`` held in window ``T`` and the slicer mode
of index ``n`` on that pair. The unit keeps the previous error of every pair,
so after a change of reference pair the first detector value already pairs
the new pair's symbol with its own error. ``TARGET`` is unsigned. In training
the mean of ``sg(x) e(n - 1)`` is 512 times the precursor in units of the
cursor (``|x| = 512``). In data mode ``v(n)`` is the precoded symbol ``x(n)``
plus the precoder's feedback sum, which does not depend on ``x(n)``, and
``x(n)`` is uniform over ``[-1024, 1024)``, so ``3/4 v(n) e(n - 1)`` has the
same mean and the loop settles where the precursor is ``TARGET / 2048`` of the
cursor in either mode. ``ted`` fits 28 bits and is sign-extended (the
data-mode product needs 27 bits only next to the switch, where ``e(n - 1)`` is
still a training error). A later phase raises the precursor and lowers
``ted``.

We do not use the rebuilt data symbol here, although its sign would do in
principle. The rebuild runs through ``1 / (1 + B(z))``, and when the reference
pair's feedback taps are not minimum phase a single decision error grows
without bound. On the 100 m channel the reference pair's first feedback tap
is about 1.3 times the cursor (the phase sits 0.67 UI before the pulse peak),
so after the first error the sign of ``x`` no longer follows the partner, the
detector sees only its ``TARGET`` term and the loop walks away from the frozen
precoder.
The loop runs while enabled (the state is from ``LOOP_START.TED`` to data, as
for the groups), released (below) and ``Q_r[T]`` is set, and in the
slave role also in an acquisition window with ``Q_r[T]`` set (see
:ref:`slave-loop`):

* ``I[T+1] = sat(I[T] + rs(ted, KI), 32)``
* ``phi[T+1] = (phi[T] + rs(ted, KP) + rs(I[T], 8)) mod 2^28``

In the master role ``KP`` and ``KI`` are ``LOOP_GAIN.TED_KP`` and ``TED_KI``.
In the slave role they are the gains of the current gear, and the phase keeps
turning by ``rs(I[T], 8)`` in the windows in which the loop does not run (see
:ref:`slave-loop`).

The shifts round half away from zero, because a floor takes half an LSB
from ``I`` in every window. The integrator then balances only where the mean
of ``ted`` is ``2^(KI - 1)``, which at ``KI = 12`` and ``TARGET = 8`` asks for
a first precursor of -8/2048 of the cursor. No phase gives that, so the loop
would walk early for good.

The phase code held in window ``T`` is bits 23 to 14 of ``phi[T]``, and bits
27 to 24 count whole symbols. In the restart window of a
start-up restart (see Sequencer) the loop does not run, and ``I``, ``phi``,
the gear ``g`` and its counter ``c`` are 0 from the next window on. In the slave role the code wraps freely and
the AFE builds the PHY clock from it. The master-role slew limit, deadband and
realignment are specified in :ref:`master-role`.

Hold
~~~~

The detector is only meaningful once the reference pair's training decisions
are right and its FFE is close to converged. Before that its mean is biased
(on the 100 m channel by tens of soft units), the integrator runs away and the
phase slides through whole symbols, so the loop starts held. With
``L = TED_HOLD.LEVEL`` and ``r`` the ``CTRL.REF_PAIR`` held in window ``T``,
the release bit is

``rel[T+1] = rel[T] or (enabled[T] and MSE_r[T] < 2^L)``

where ``enabled`` is the state condition above and ``MSE_r`` the MSE status
held in window ``T``. Outside an acquisition window the loop runs in window
``T`` only when ``L`` is 0 or ``rel[T]`` is set. Once released it stays released, through data mode and a
retrain, until the next start-up restart.

A reference pair whose phase puts a large part of the cursor into the pinned
precursor cannot train at all (on a short cable a phase 0.3 UI past the peak
leaves half the cursor there, and on the 100 m channel a phase 0.7 UI before
the peak puts a first postcursor larger than the cursor ahead of it). Its MSE
then stays near the far-end level, so while held we move the phase by half a
symbol every ``TED_HOLD.STEP`` windows spent above twice the release level. A
16-bit counter ``h`` does this. In every window ``T`` that is enabled and held
(``L`` nonzero and ``rel[T]`` clear):

* if ``MSE_r[T] < 2^(L + 1)``, ``h[T+1] = 0``,
* else if ``STEP != 0`` and ``h[T] + 1 >= STEP``,
  ``phi[T+1] = phi[T] xor 2^23`` and ``h[T+1] = 0``,
* else ``h[T+1] = min(h[T] + 1, 65535)``.

``h`` keeps its value in every other window. ``rel`` and ``h`` are 0 after
reset and from the window after a restart window on. The step flips bit 23
rather than adding half a symbol, so the search alternates between two phases
half a symbol apart and never changes the whole-symbol part. In the master
role a search that adds would walk the line offset to the edge of its range
on a pair that cannot train.
A pair that trains slowly at a usable phase falls below ``2^(L + 1)`` (3 dB
above the release level) within a few thousand windows and is never
stepped, while a pair that cannot train stays near 49 dB at 1 m and 51 dB at
100 m (channel seed 1, register reset values).

.. _slave-loop:

Slave role
~~~~~~~~~~

In the slave role the AFE builds the PHY clock from the code and the link
partner may run up to 100 ppm off our crystal. At 100 ppm the partner's
symbols slide past a still code by one symbol every 10,000 windows, so the
loop must find the partner's frequency before the reference pair trains and
keep it in ``I`` for the life of the link. One ppm is
``2^24 * 256 / 10^6``, about 4,295 in ``I``, so 100 ppm is ``I`` of about
429,500.

Frequency acquisition
  The training detector cannot do this, because it is biased by tens of soft
  units while the reference pair's equalizer converges, and a loop released
  on it turns the bias into a frequency. The echo state offers a better
  signal. Our transmitter and our sampling share the recovered clock, so the
  echo does not move when the code moves, and once the echo canceller has
  taken out most of the echo the residual on the reference pair is the
  partner's signal through a still FFE (main tap only), plus NEXT and echo
  residue. Those are uncorrelated with the partner's symbols, but they are
  not time-reversible, so they give the detector below a small mean of its
  own. So we run the loop in the echo state on the residual. With ``S = TED_FREQ.START``, the
  window ``T`` is an *acquisition window* when the role is slave, ``S`` is
  nonzero, the state held in ``T`` is echo, that state has been held for at
  least ``S`` windows before ``T`` (the state counter of the Sequencer section
  is at least ``S``) and ``rel[T]`` is clear. Its detector value is

  ``ted[T] = 2^9 (sg(z(n)) z(n - 1) - sg(z(n - 1)) z(n))``, with
  ``z(k) = e_r(k) - rs(e_r(k - 1), 1)``

  where ``n = T - 9``, ``e_r`` are the reference pair's errors (in residual
  mode the residual itself) and ``sg`` is as for the training detector.
  The unit keeps the last two errors of every pair, so after a change of
  ``CTRL.REF_PAIR`` the first value already uses the new pair's own
  history. The loop runs in an acquisition window when ``Q_r[T]`` is set,
  with the gains of the current gear, and its update counts towards the next
  gear shift exactly as a released window does. The hold's release and
  search rules are unchanged and act only from ``LOOP_START.TED`` on. With
  ``LOOP_START.TED`` at the echo state a search step can fall in an
  acquisition window, and it then flips bit 23 of
  ``phi[T] + rs(ted, KP) + rs(I[T], 8)``. Acquisition ends at the release
  bit alone, so with ``TED_HOLD.LEVEL`` 0 ``STATUS.FREQ_LOCKED`` can be set
  while acquisition windows still run.

  This is the symmetric Mueller-Muller detector with sign decisions. Its
  mean over the partner's symbols is periodic in the sampling phase with one
  stable zero per symbol, and it needs no level and no decision of ours. The
  prefilter ``1 - z^-1 / 2`` lifts the band edge that carries the timing
  content. On the echo-state residual of channel seed 1 the detector's
  peak mean against its standard deviation is 0.29 at 100 m with the
  prefilter and 0.07 without it, and its mean across the symbol is 0.02 of
  the peak at 100 m, 0.51 at 30 m and 0.78 at 1 m, so the mean has a zero at
  every length but with little room at 1 m. The acquisition loop's zero is
  not the training detector's. It lay 0.38, 0.19 and 0 UI early of it at
  1, 30 and 100 m in phase traces of seed 1, and the loop moves there after
  the release.

Flywheel
  In every window ``T`` in which the loop does not run, in every state and
  idle included, ``phi[T+1] = (phi[T] + rs(I[T], 8)) mod 2^28`` and
  ``I[T+1] = I[T]``. A hold (the FFE phase before the release, quiet,
  refresh, a retrain or any other window with ``Q_r[T]`` low)
  therefore stops only the detector's updates, never the frequency. In a
  held window with a half-symbol search step the flywheel term is added
  first and the step is applied to the sum. ``I`` is 0 until the loop
  first runs, and a start-up restart clears it, so the phase stands still
  until the first acquisition or release window.

Gears
  The loop acquires with wide gains and narrows in steps. With
  ``TED_GEAR.KP_ACQ``, ``KI_ACQ`` and ``STEP``, gear ``g`` (0 to 15) uses

  * ``KP_g = min(KP_ACQ + g, TED_KP)``,
  * ``KI_g = min(KI_ACQ + 2 g, TED_KI)``.

  Gear ``g`` is the *last gear* when ``KP_g = TED_KP`` and ``KI_g = TED_KI``,
  or when ``g = 15``, and with ``STEP = 0`` every gear counts as the last
  gear. A 16-bit counter ``c`` counts the windows in which the loop runs while
  a shift is still possible. In such a window ``T`` with ``STEP != 0`` and ``g[T]`` not the
  last gear, ``g[T+1] = g[T] + 1`` and ``c[T+1] = 0`` when
  ``c[T] + 1 >= STEP``, else ``c[T+1] = c[T] + 1``. ``g`` and ``c`` keep
  their values in every other window, through quiet, refresh and a retrain,
  and are 0 after reset and from the window after a restart window, so ``c``
  never passes ``STEP - 1``. With ``STEP = 0`` every window uses ``TED_KP``
  and ``TED_KI`` in place of the formulas above, and ``g`` and ``c`` stay
  where they are. The window ``T`` uses the gains of ``g[T]``, so the first window of
  a new gear already runs with its gains. ``PHASE.GEAR`` reads ``g[T]``. The
  master role never shifts gears and runs at ``TED_KP`` and ``TED_KI``
  whatever ``g`` holds.

Frequency lock
  ``STATUS.FREQ_LOCKED`` held in window ``T`` is set in the slave role when
  the loop is released (``TED_HOLD.LEVEL`` is 0 or ``rel[T]`` is set) and
  ``g[T]`` is the last gear. With ``STEP = 0`` it is therefore set from the
  release on, and with ``LEVEL = 0`` as well from reset. It is 0 in the
  master role.

While both gains move, a step halves the proportional gain and quarters the
integral gain, so the damping stays the same and the loop bandwidth halves.
Once ``KP`` has reached ``TED_KP`` only the integral gain narrows. At the
reset values (``KP_ACQ`` 2, ``KI_ACQ`` 6, ``STEP`` 8,192 and ``START``
8,192) the loop starts 8,192 windows into the echo state at ``KP = 2`` and
``KI = 6`` and reaches the tracking gains 3 and 10 after two steps, still
inside the 60,000-window echo state. In phase traces of the 30 m channel of
seed 1 the integrator ended the echo state at -2.1 ppm with the partner on
our frequency and at +96 to +97 ppm against a partner at -100 ppm, where the
phase then moved 0.16 UI against the partner in the 20,000 windows around
the start of the FFE state, while the reference pair's FFE trained under the
hold.

The acquisition needs the echo canceller to have taken out most of the echo
first, because of the residue's own mean, and about ``2 STEP`` windows more
to reach the last gear and settle there. So ``START + 2 STEP`` must leave a
margin before the echo state ends, and a start-up with a shorter echo state
scales both (the link checks with a 20,000-window echo state use 2,048 and
4,096). On the reduced 1 m channel of seed 1 with the partner on our
frequency, a start at 8,192 in a 20,000-window echo state left ``I`` at
-34 ppm and the export check restarted the start-up, while a start at 2,048
held the link. The gears are then done before the release, which matters on
the 100 m channel: a wide gear that is still running while the FFE
converges turns the training detector's bias into a frequency (about
-200 ppm with the partner on our frequency, ``startup_100m.py``, seed 1).
For the same reason ``START = 0`` needs ``TED_GEAR.STEP = 0`` as well.

At the tracking gains the integrator's time constant is about ``2^15``
windows and the proportional path sets the jitter. The integrator must
settle well inside a ppm, because the flywheel alone carries the phase
through quiet. At ``TED_KI`` 12 (time constant ``2^17``) the 100 m link at
+100 ppm still held 1.5 ppm of the acquisition error 100,000 windows into
data mode, the phase moved 0.076 UI in 50,000 windows of quiet and the link
was lost. At ``TED_KI`` 10 it moved 0.004 UI and the link held.

With ``START = 0`` there is no acquisition and the phase slides freely
until the Hold subsection releases the loop. The reference pair's MSE dips
every time the sliding phase passes a phase at which it can train, and the
release comes at one of the first dips. On the 1 m and 30 m channels at
-100 ppm that dip comes before the FFE has converged, the biased detector
cannot hold the phase and the link is lost, which is why the acquisition
exists.

Front-end loops
---------------

AGC
  Runs in the AGC state. Per pair, ``m = max(m, |adc(T)|)`` every window. At
  the end of each block of 256 windows, counted from entry into the state, the
  PGA code steps down by one (not below 0) when ``m >= AGC.HIGH``, up by one
  (not above 63) when ``m < AGC.LOW``, and ``m`` clears. The code resets to 32.
  When both thresholds are met (``LOW > HIGH``) the step down wins. Leaving
  the AGC state clears the block counter and ``m``. The restart window of a
  start-up restart does not count, because its end clears them as well (see
  Start-up restart), so the first block then starts one window after entry.

Digital gain
  ``G[T+1] = clamp(G[T] - rs(e v, GAIN_SHIFT), 0, 2^24 - 1)`` with
  ``e = e_p(T - 9)``, ``v = v_p(T - 9)``, while enabled and ``Q_p[T]``.
  The junction applies ``gf = G >> 4`` (20 bits), and ``g = G >> 8`` is the
  16-bit gain that ``GAIN_p`` reads and the canceller step normalization
  uses. ``G`` is loaded with ``GAIN_INIT * 256`` at every window
  edge, the one before window 0 included, at which the sequencer is idle.
  At the edge before window 0 the gain takes ``GAIN_INIT`` from the
  configuration copy held before that edge. The copy follows the registers
  while ``STATUS.DP_READY`` is low, so after a soft reset the gain starts
  from the ``GAIN_INIT`` of a write that completes up to two cycles after
  the write that clears ``CTRL.SOFT_RESET``, and after ``rst_n`` from the
  reset value, since no write can complete that early.
  The step rounds half away from zero because a floor would raise the gain
  by half an accumulator LSB per qualified window on average.

Baseline wander
  ``W[T+1] = sat(W[T] + (e << BLW_SHIFT), 32)`` while enabled and ``Q_p[T]``,
  and ``w = sat(W >> 4, 27)``.

Clip counter
  Counts clipped words per pair in every state, saturating at 65535. The
  clip block also runs in every state.

Sequencer
---------

The states and their order are idle (0), AGC (1), echo (2), FFE with timing
(3), NEXT (4), DFE (5), export (6), data (7), quiet (8) and refresh (9).
``state[0]`` is idle. The sequencer leaves idle when ``CTRL.START`` is set.
The AGC phase lasts its programmed number of windows. The four adaptation
phases take their duration as a maximum and end earlier once every pair has
converged. The DFE phase also waits until the symbol alignment is quiet. At
its end the sequencer either exports or starts again from AGC.

.. list-table::
   :header-rows: 1

   * - State
     - Slicer
     - Adapting groups
     - Leaves
   * - idle
     - residual
     - none
     - ``CTRL.START``
   * - AGC
     - residual
     - AGC loop
     - after ``DURATION_AGC``
   * - echo
     - residual
     - echo head and tail
     - after ``DURATION_ECHO`` or on convergence
   * - FFE and timing
     - training
     - echo, FFE, timing, gain, BLW
     - after ``DURATION_FFE`` or on convergence
   * - NEXT
     - training
     - adds NEXT
     - after ``DURATION_NEXT`` or on convergence
   * - DFE
     - training
     - adds DFE
     - after ``DURATION_DFE`` or on convergence, once the alignment is quiet,
       to export or AGC
   * - export
     - training
     - all but DFE (frozen)
     - PCS data announcement
   * - data
     - data per pair
     - all but DFE
     - low-power request or MSE alarm

The table gives the adaptation order that the requirements name. Which state
starts a group is set by its ``GROUP.START`` field, and the reset values start
the DFE together with the FFE in the FFE state (``GROUP_DFE`` 0x0300_0100),
because PAM-2 training slices with the DFE from that state on and a first
postcursor tap held at its training level would leave the FFE to cancel the
rest alone. The DFE state then only adds time. A group is enabled in window
``T`` when ``state[T]`` is from 2 to 7 and at or after the group's start state
(``GROUP.START``), the group is not frozen by its register, and for the DFE
the state is before export. Its shift is
``MU_ACQ`` in its start state and ``MU_TRACK`` in later states. The gain, BLW
and timing loops use ``LOOP_START`` in the same way. Every group keeps adapting
decision-directed after its start, because residual-mode echo training alone
only reaches the far-end level.

The state held in window ``T + 1`` follows from the state, counter, MSE values
and inputs held in window ``T``. The counter ``count[T]`` is 0 in the first
window of every state and counts windows from there, saturating at
``2^20 - 1``. A phase of duration ``D`` ends at the first edge where
``count + 1 >= D`` with the duration held in that window, so it occupies
exactly ``D`` windows (a duration of 0 acts as 1), and a duration shortened
under a running phase ends it at the next edge. The DFE phase is the one
exception, because it also waits for the symbol alignment (see Convergence). Clearing ``CTRL.START`` after
idle has no effect. Refresh ignores ``pcs_lpi_i`` and always lasts
``DURATION_REFRESH`` windows. A request still high at its end gives exactly
one data window, and the state held in the window after it is quiet again.

Convergence
~~~~~~~~~~~

We trust the MSE average once it has run for ``S = 2^(MSE_SHIFT + 2)``
windows, four of its time constants, with ``MSE_SHIFT`` held in the window
concerned. An adaptation phase also ends at the edge that ends window ``T``
when

* ``count[T] + 1 >= S``, and
* ``MSE_p[T] < THRESH`` for all four pairs, where ``MSE_p[T]`` is the MSE
  status held in window ``T`` and ``THRESH`` is the phase's own register
  (``MSE_THRESH_ECHO``, ``_FFE``, ``_NEXT`` or ``_DFE``).

A threshold of 0 turns the early end off, so the phase runs to its duration.
With the default ``MSE_SHIFT`` of 10 a phase therefore lasts at least 4,096
windows unless its duration is shorter. The reset thresholds of the FFE,
NEXT and DFE phases are reached only where the link gets as far as on a
short cable, so on longer cables these phases run to their durations.
``MSE_THRESH_ECHO`` resets to 0, because the residual-mode echo level is the
far-end signal and says little about the echo canceller. It is lowest on a
long cable, and on the 100 m channel a threshold of 300,000 ended the echo
phase after 9,118 windows, after which pair 3 never trained. The runs that
set the reset values are in ``dv/targets/README.rst`` (Convergence
thresholds).

When the DFE phase ends in window ``T``, by either rule, the state held in
window ``T + 1`` is export if ``MSE_THRESH_DATA`` is 0, if
``count[T] + 1 < S``, or if ``MSE_p[T] < MSE_THRESH_DATA`` for every pair.
Otherwise the start-up restarts from AGC, as described next. A DFE phase
shorter than ``S`` exports unchecked because its average still carries the
residual-mode errors of the AGC and echo phases. With 600-window phases on
the 1 m channel, for example, the averages still read about 400,000 at the
end of the DFE phase, which would restart every shortened start-up.

The DFE phase ends only at the edge that ends a window ``T`` in which the
symbol alignment is quiet (Symbol alignment, Final choice, restart and
retrain; this has nothing to do with the quiet state of the sequencer) and
one of the two rules holds on the values held in that window. While the
alignment is not quiet the state stays DFE and the counter runs on, so the
phase ends at the first quiet window in which a rule holds, and the export
check is decided on the values of that window. A wait that takes the DFE
state to ``S`` windows or more therefore makes the check apply to a
shortened DFE phase that would have exported unchecked. For example, with
``DURATION_DFE`` of 1 and a move by -1 decided in the last NEXT window
``T_n``, the DFE state lasts until ``h_p`` of the pair has run out, 4,095
windows after the move edge, or until a return three windows after the
return decision. A move by +1 decided there keeps it for the windows
``T_n + 1`` to ``T_n + 2`` only, so it ends at the edge that ends
``T_n + 3``. Without a move or return near its end the DFE phase keeps its
exact duration.

Start-up restart
~~~~~~~~~~~~~~~~

A failed export check in window ``T`` makes window ``W = T + 1`` the *restart
window*, and so does a crossing blocked at the edge of the line-offset range
before data (see Range of the line offset). Its state is AGC, ``RESTARTS.STARTUP`` counts up (saturating at 65535) and the RESTART
interrupt fires. The sequencer holds ``seq_all_restart_q`` high in exactly the
restart window and in no other window. Leaving idle is not a restart and does
not raise it.

Each unit returns its loop state to the reset value on that signal:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cleared
     - Held from
   * - ``lor_lms``
     - every adapted coefficient
     - see the LMS engine section
   * - ``lor_rxfront``
     - ``G`` to ``GAIN_INIT * 256``, the BLW accumulator to 0, PGA codes to
       32, AGC block counter and ``m`` to 0
     - window ``W + 1``
   * - ``lor_ted``
     - ``I``, ``phi``, gear ``g`` and its counter ``c`` to 0, and the
       follower (see Output follower)
     - window ``W + 1``
   * - ``lor_afe_if``
     - line offset walks back to 0, one place per window
     - window ``W + 5`` (first step)

So the front end and the timing loop clear at the edge that ends the restart
window, and the cancellers start again from a nominal line.

The AGC state that the restart window begins lasts at least 19 windows
(``RestartAgcWindows``), whatever ``DURATION_AGC`` holds. It ends at the
first edge where ``count + 1 >= max(D, 19)``, with ``D`` the duration held in
that window, and a later restart inside it starts the 19 windows again. The
walk back moves the lines in windows ``W + 5`` and ``W + 6`` at most, and an
echo or NEXT update read in the 13 windows from a move on takes its regressor
from the moved line and its error from the old one (see Adaptation around a
realignment), so the first echo update must be read no earlier than window
``W + 19``. The AGC state entered from idle keeps its plain duration, because
the line offset is then 0. The slicer needs nothing, because AGC is a residual-mode state. The
MSE averages, the clip and impulse counters, ``RESTARTS``, the time base, the
output side and the registers are kept.

MSE alarm and retrain
~~~~~~~~~~~~~~~~~~~~~

In data the sequencer watches every pair's MSE against ``ALARM_THRESH``. The
alarm is *armed* in window ``T`` when ``ALARM_CTRL.ENABLE`` is set, ``state[T]``
is data and ``count[T] + 1 >= S``. Per pair a timer counts the consecutive
armed windows in which the MSE is above the threshold:

``c_p[T+1] = min(c_p[T] + 1, 65535)`` when armed and
``MSE_p[T] > ALARM_THRESH``, else 0.

Pair ``p`` fires in window ``T`` when it is armed, ``MSE_p[T] > ALARM_THRESH``
and ``c_p[T] + 1 >= max(HOLDOFF, 1)``. Quiet and refresh are not data and the
counter restarts on entering data, so the timer stays at zero in quiet, in
refresh and for the first ``S - 1`` windows after every entry into data, from
export or from refresh. That last span is the settle time in which the echo
re-converges after a refresh.

When at least one pair fires in window ``T`` and ``pcs_lpi_i`` is low, the
block retrains. The state held in window ``T + 1`` is ``ALARM_CTRL.RETRAIN_STATE``
when that field is 1 to 5, and echo (2) for any other value. Coefficients,
gain, BLW, PGA codes and timing loop state (with the release, the gear and,
in the slave role, the turning phase) are all kept (there is no restart
clear). ``RESTARTS.RETRAIN`` counts up (saturating at 65535),
``STATUS.MSE_ALARM`` takes the set of pairs that fired and keeps it until the
next retrain (reset value 0), and the MSE_ALARM and RETRAIN interrupts fire.
From the retrain state the start-up order runs on as usual, including the
export check at the end of the DFE phase. When ``pcs_lpi_i`` is high in the
firing window the state moves to quiet and the alarm is dropped.

Interrupt events
~~~~~~~~~~~~~~~~

Every source of ``IRQ_STATUS`` is a one-cycle pulse in ``irq_events_t``. It
is high in the slot-0 cycle of the window ``T`` given below, so the status bit
is set at the edge that ends that cycle.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Window ``T`` of the pulse
   * - 0
     - EXPORT_READY
     - ``state[T]`` is export and ``state[T-1]`` is not
   * - 1
     - DATA_MODE
     - ``state[T]`` is data and ``state[T-1]`` is export
   * - 2
     - CLIP
     - ``adc(T-1)`` of some pair is -1024 or 1023
   * - 3
     - STATE
     - ``state[T] != state[T-1]``
   * - 4
     - MSE_ALARM
     - an alarm fired in window ``T - 1`` and started a retrain
   * - 5
     - RETRAIN
     - as MSE_ALARM
   * - 6
     - RESTART
     - ``T`` is the restart window
   * - 7
     - IMPULSE
     - an impulse of some pair met the counting rule in window ``T - 1``
       (counted or, at 65535, would have been)
   * - 8
     - DIAG_DONE
     - the diagnostics results are first held in window ``T``
   * - 9
     - LINE_BLOCK
     - ``b[T-1]`` is set and ``b[T-2]`` is not (see Range of the line offset)

``COUNT_p`` counts a clip or an impulse from the window of its interrupt
pulse, ``RESTARTS.STARTUP`` counts a start-up restart from the restart window
and ``RESTARTS.RETRAIN`` counts a retrain from the window after the firing
window.

Export and data switch
~~~~~~~~~~~~~~~~~~~~~~

.. _data-switch:

In export the DFE is frozen and ``STATUS.EXPORT_READY`` and its interrupt are
raised. The PCS then pulses ``pcs_data_start_i`` when the first precoded symbol
will be the PCS output held in window ``T_a + 32``, where ``T_a`` is the window
in which the pulse is sampled. The state is data from window ``T_a + 1``.
Physical pair ``p`` slices in data mode from index
``n_p = T_a + 32 - 12 - d_p + a_p`` on, with ``d_p`` the clamped ``SKEW``
and ``a_p`` the alignment held in window ``T_a``, and the errors of indices
``n_p`` to ``n_p + 23`` are not qualified. The alignment is final by then,
because the DFE phase ends only when no move or return is in flight and no
check or return is active in export. A retrain keeps this window, and the first
export window after the announcement is its last, so an index sliced after
that window is qualified as usual. In the master role the pulse must not be
sampled in the first 32 windows of the export state, because a realignment
taken before export can still move the symbol that ``T_a + 32`` names, and
the follower takes no crossing from export until the switch is done (see
:ref:`master-role`).

Quiet and refresh
~~~~~~~~~~~~~~~~~

In data, ``pcs_lpi_i`` high moves to quiet, where every loop, the leak, the
monitor average and every LMS update hold and qualify is low. In the slave
role the phase keeps turning at the frequency held in ``I`` (see
:ref:`slave-loop`), so the sampling instant stays with the partner. When
``pcs_lpi_i`` falls the state moves to refresh for ``DURATION_REFRESH``
windows, still holding, and then back to data. The MSE alarm is disarmed in
both states and for the settle time after them.

Monitor
-------

``A[T+1] = min(A[T] - (A[T] >> MSE_SHIFT) + e_p(T - 9)^2, 2^40 - 1)``,
updated while the state is from AGC to data and the index is valid.
``MSE_p`` held in window ``T`` reads ``min(A[T] >> MSE_SHIFT, 2^32 - 1)`` with
the ``MSE_SHIFT`` held in that window, in soft units squared.

SNR
~~~

Each pair's SNR is worked out from its MSE without a divider. We take the
leading one of the MSE and look the six bits below it up in a 64-entry log
table. ``SNR_p`` is unsigned 8.8 dB (1/256 dB per LSB) of the mean PAM-16
power ``64^2 * 85`` over the MSE. For ``M = MSE_p[T] > 0``

* ``m`` is the index of the leading one of ``M`` (0 to 31),
* ``i = floor(M * 64 / 2^m) - 64``, the six bits below the leading one, read
  as zeros below bit 0,
* ``SNR_p = max(14187 - LM[m] - LF[i], 0)``,

where ``LM[m] = round(2560 log10(2^m))`` and
``LF[i] = round(2560 log10(1 + i / 64))`` are rounded to the nearest integer
(no entry lies within 0.004 of a half) and 14187 is
``round(2560 log10(64^2 * 85))``. ``M = 0`` gives 65535. The value computed
from ``MSE_p[T]`` is held from window ``T + 1``, and the reset value is 65535.
For example ``M = 1000`` gives ``m = 9``, ``i = 61``, ``LM = 6936``,
``LF = 744`` and ``SNR = 6507`` (25.418 dB). Note that the reference is the
data-mode power, so in training, where the symbols are +512 and -512, the
reading is 1.23 dB above the true PAM-2 SNR.

Cable diagnostics
~~~~~~~~~~~~~~~~~

A search finds the largest reflection in the echo response of one physical
pair (``DIAG_CTRL.PAIR``, before the pair map). It streams
the echo coefficients past one comparator, one tap per cycle, as the LMS
update port presents them, so nothing searches an array and adaptation goes on
undisturbed. Head and tail taps are compared on the head-tap LSB scale: the
amplitude of a head tap is its stated value (18 bits) and that of a tail tap
is its stated value times 4, so a fault at 10 m (about tap 20, in the head
bank) is found as well as one in the tail.

Writing 1 to ``DIAG_CTRL.START`` starts a search. Say ``diag_start`` is held
in window ``T_s``. ``PAIR``, ``FIRST_TAP`` and ``TAP_LENGTH`` are taken from
that window and kept for the whole search. The scan begins in the first
window ``T_0 > T_s`` with ``T_0 mod 4 = 0`` and takes one round per LMS echo
lane, ``L = 19`` rounds at full size and 3 at reduced size. In window
``T_0 + 4 l + q``, slot ``s``, it reads tap ``j = 12 l + 3 q + s`` from lane
``l``. The value read is the full register that the LMS engine reads for the
update of tap ``j`` in that same window, so taps are visited in ascending
order and every tap once. A tap takes part when
``FIRST_TAP <= j < 224`` (32 at reduced size).

The search keeps a best tap, starting from ``FIRST_TAP`` with amplitude 0. A
tap replaces it when the magnitude of its amplitude is strictly larger, so
of equal magnitudes the lowest tap wins. If no tap takes part, or every
amplitude is 0, the result is ``FIRST_TAP`` with amplitude 0.

.. list-table::
   :header-rows: 1

   * - Register
     - Result
   * - ``DIAG_TAP``
     - best tap ``j``
   * - ``DIAG_AMPLITUDE``
     - its signed amplitude (18 bits, head-tap LSB)
   * - ``DIAG_DISTANCE``
     - ``max(j + o_d, 0) * TAP_LENGTH`` (24 bits)

Here ``o_d`` is the line offset held in window ``T_s``, taken with the other
fields. A reflection keeps its tap across a line move, but tap ``j`` then
meets a transmit word ``2 + o_line + j`` symbols old, so we add the offset to
report the distance from nominal tap 0. For example a reflection found at tap
40 with ``o_d = -2`` is reported at 38 tap lengths.

The results are held from window ``T_0 + 4 L + 1`` on and keep the previous
search's values until then (all three reset to 0). ``STATUS.DIAG_BUSY`` is
high from window ``T_s + 1`` to ``T_0 + 4 L``, and the DIAG_DONE interrupt
fires in window ``T_0 + 4 L + 1``. A ``START`` that arrives while a search is
busy is ignored. A search runs in every sequencer state and is not stopped by
a state change, a retrain or a restart. It simply reports the registers as it
read them, so a restart clear in the middle of a search leaves the taps read
after it at 0.

Output side
-----------

Each pair's soft value, decision and erasure bit enter a deskew FIFO of
depth ``D_p = d_p + 1 - a_p``, where ``d_p`` is the pair's ``SKEW`` (0 to
12, larger values act as 12) and ``a_p`` its alignment. ``D_p`` therefore
ranges over 0 to 14, and every FIFO is sized for a depth of 14 plus the
spare entry of Output reads. The nominal symbol of depth lets a pair
programmed to 0 or 12 move either way. The four FIFOs are read together
once every one holds its depth, and ``pcs_rx_valid_o`` is asserted from
window ``11 + max(D_p)`` on, which is ``12 + max(d_p)`` while every
alignment is 0. Logical lane ``i`` then takes
physical pair ``PAIR_MAP.LANE_i`` and, when ``PAIR_MAP.POL_i`` is set, negates
soft value and decision (the soft value saturates at 8191, the decision needs
no saturation). The output held in window ``T`` uses the pair map, polarity
and ``D_p`` held in window ``T - 1`` (``SKEW`` and ``a_p`` held in that
window). Before the first read, and whenever ``D_p`` of a pair changes, each
pair realigns to its newest ``D_p + 1`` entries, so a change takes effect at
once and symbols may repeat or be skipped at that point. For example a pair
with ``SKEW`` 3 that moves by -1 goes from depth 4 to 5, and its next read
repeats the symbol it read last. A return takes it back to depth 4, and its
next read skips one symbol. A pair that holds fewer than ``D_p + 1``
entries when its depth changes puts the output side back to aligning, as
before the first read.

.. _master-role:

Master role
-----------

In the master role (``CTRL.ROLE_MASTER``, written only while the sequencer is
idle) the link partner is loop-timed to us, so the code steers only the ADC
sampling phase against our own transmit grid. Every code step then moves the
sampled echo, so the code must not dither, and a change of the whole-symbol
part moves the transmit delay lines by one place. The loop equations of the Timing loop
section still compute ``I`` and ``phi``, and an output follower sits between
``phi`` and the AFE.

Output follower
~~~~~~~~~~~~~~~

The follower holds a 14-bit position ``o`` (bits 13 to 10 whole symbols,
bits 9 to 0 the code). With ``u = phi[27:14]`` and
``d = (u - o) mod 2^14`` read as a signed 14-bit number, in every window ``T``
in which the loop is enabled (as in the Timing loop section):

* a step is allowed when the hold counter is 0 and, once
  ``STATUS.PHASE_ACQUIRED`` is held, at least ``max(TED_CTRL.SLEW, 1)``
  windows have passed since the previous step (``T - T_step >= SLEW``).
  Before acquisition a step is allowed in every window, so the follower
  catches up with the loop quickly and the slew limit keeps the code still
  in steady state;
* an up step (``o + 1``) is taken when ``d > DEADBAND`` and a down step
  (``o - 1``) when ``d < -DEADBAND``, both modulo 2^14;
* a step that changes bits 13 to 10 of ``o`` is a *crossing*, and it loads
  the hold counter with 18. The hold counter counts down by one in every
  enabled window. A crossing in the direction opposite to the last crossing
  ``c`` needs ``|d| > DEADBAND + 16`` in place of ``|d| > DEADBAND``, and
  every other crossing needs only the deadband;
* ``c`` is +1 after a forward and -1 after a backward crossing. It is set in
  the window that takes the crossing and cleared to 0 in every other enabled
  window whose code ``o[9:0]`` lies from 16 to 1007, so it lasts only while
  the code stays within 16 codes of the boundary;
* no crossing is taken while the state is export, in the first 64 windows of
  the data state (windows ``T_a + 1`` to ``T_a + 64``, counted from the
  announcement whatever the state in them), while a cable diagnostics search
  is busy (``STATUS.DIAG_BUSY`` held in window ``T``), or while the
  ``FREEZE`` bit of ``GROUP_EC_HEAD``, ``GROUP_EC_TAIL`` or ``GROUP_NEXT``
  is set. The follower then waits at the boundary code and the other steps
  go on.

The hysteresis keeps the code from dithering across the boundary, since every
crossing costs a symbol on the outputs and 43 windows of adaptation. For
example, after a forward crossing onto code 0 a noisy ``phi`` must fall 19
codes below ``o`` (deadband 2) before the follower steps back, while a far end
that keeps drifting forward carries the code on to 1, 2 and so on at the slew
rate. A hysteresis on every crossing would instead hold the follower at code
1023 under a slow drift until ``phi`` led by 19 codes, and the follower would
then catch up at the slew rate, a sudden move of the sampled echo that the
cancellers follow only slowly.

The slew timer counts enabled windows only, so ``T - T_step`` leaves out the
windows in which the loop was disabled. It saturates at 255. The step of
window ``T`` is held from window ``T + 1``, and the phase code held in window
``T`` is ``o[9:0]``. A crossing whose new position is held in
window ``C`` is a *realignment* with shift window ``S = C + 4``, the first
window whose ADC word carries the new alignment. It is *forward* for an up
step (the code wraps from 1023 to 0) and *backward* for a down step. The
code holds for 18 enabled windows after a crossing, one more than the latest
consumer of a realignment (the output side at ``C + 17``), so no unit ever
has two realignments in flight at its own point of action. ``o``, ``c``, the slew
timer and the hold counter reset to 0. A start-up restart clears ``o``, ``c``
and the slew timer like ``phi`` and loads the hold counter with 18, so the
line has walked back to nominal before the follower can cross again. All four
keep their values while the loop is disabled and in the slave role. The clear of a restart is not a
crossing. In the slave role the code is ``phi[23:14]`` and there is no
realignment.

Loop limit
~~~~~~~~~~

The detector sees the phase that the follower applies, not ``phi``, so in the
master role ``phi`` may lead ``o`` by at most ``D = DEADBAND + 17`` codes,
enough for a crossing. With ``phi'`` and ``I'`` the values that the Timing
loop equations give for window ``T + 1`` and ``d' = (phi'[27:14] - o[T]) mod
2^14`` read as a signed number, ``phi[T+1]`` is ``((o[T] + D) mod 2^14) <<
14`` when ``d' > D``, ``((o[T] - D) mod 2^14) << 14`` when ``d' < -D`` and
``phi'`` otherwise. The clamp acts only in the windows in which the loop
runs, and ``phi`` holds in every other window as usual. In a window that
clamps, and in a window with a blocked crossing (see Range of the line
offset), ``I`` keeps its value, so the integrator cannot wind up while the
follower catches up or waits at the edge. A search step of the Hold subsection is not clamped, since
the loop does not run then. It keeps ``phi`` in its symbol, and the follower
walks to it one code per window and may cross on the way.

Acquisition
~~~~~~~~~~~

An acquisition counter counts the consecutive windows in which the loop runs
(enabled, released and ``Q_r`` set, see Timing loop) with ``|d| <= DEADBAND``,
saturating at ``TED_ACQUIRE``, and clears on any other window in which the loop
runs and on a half-symbol search step of the Hold subsection. When it reaches
a nonzero ``TED_ACQUIRE``, ``STATUS.PHASE_ACQUIRED`` sets and the integrator
``I`` holds its value, since the partner has no frequency offset to track.
The proportional path keeps running. The bit clears only on a start-up
restart, when the loop is disabled, and in the slave role, where it is always
0.

We count only the windows in which the loop runs because a loop that is
still held sits at ``d = 0`` by construction. Counting those windows would
set the bit before the release, hold ``I`` at 0 and slew-limit the follower,
which then cannot reach the other half of the symbol between two search
steps.

In terms of windows, with the count ``a[T]``, a window ``T`` in the master
role in which the loop runs gives ``a[T+1] = min(a[T] + 1, TED_ACQUIRE)`` when
``|d| <= DEADBAND`` and 0 otherwise, a window with a search step gives
``a[T+1] = 0``, and every other window keeps the count, like the follower's
other state. The bit is held in window ``T + 1`` when window ``T`` is enabled
in the master role and the bit is held in window ``T`` or ``a[T+1]`` equals a
nonzero ``TED_ACQUIRE``. ``I`` holds (``I[T+1] = I[T]``) in every window ``T``
that holds the bit. A start-up restart clears the count like ``phi``.
``TED_ACQUIRE = 0`` never sets the bit, so in the master role it also keeps
the symbol alignment check (see Symbol alignment) from ever starting.

Following the far end
~~~~~~~~~~~~~~~~~~~~~

Once the phase is acquired, the loop follows a movement of the partner's
phase with the proportional path, and the follower passes it on at one code
per ``SLEW`` windows at most. In the master role every code step also moves
our sampling instant against our own transmit grid, so the sampled echo and
NEXT change with it and the cancellers must adapt to the new phase at their
tracking step sizes. The rate of drift that the link can follow is therefore
set by the cancellers, not by the follower or the detector.

On the 30 m channel (seed 1, reset values, ``dv/targets/master_100m.py
--length 30 --start-offset 0.29 --drift 1024``) a far-end drift of one code
every 1,024 windows through the boundary keeps every decision right. The
slicer SNR falls by 3.4 to 4.5 dB while the drift lasts and is back within
1 dB 46,080 windows after the crossing, and the crossing itself costs 0.9 to
2.8 dB. At one code every 256 windows the loop still tracks within 5 codes,
but the cancellers fall behind, the SNR drops by 10 dB within about 30 codes
and the partner is lost. A far-end step of a third of a symbol is not
followed either. The decisions fail at once, the data-mode detector is left
with its ``TARGET`` term and walks the phase forward at one code every 120 to
200 windows. A cable that warms up moves its delay many orders of magnitude
slower than these drifts. The runs behind these figures are listed in
``dv/targets/README.rst``.

Line move
~~~~~~~~~

Every canceller reads its transmit words from the delay lines of
``lor_afe_if``, and a realignment moves the four lines, never a coefficient.
Line age ``a`` held in window ``T`` is

``t(T - R - o_line[T] - a)``

with the look-ahead ``R = 2`` (``LineAhead``) and the line offset
``o_line[T]``, a signed value from -2 to 2 (``LineOffsetMax``) that resets to
0. Tap ``j`` of the estimate of ADC word ``n`` reads age ``j`` held in window
``n``, so at nominal it meets ``t(n - 2 - j)``, and the LMS regressor of tap
``j`` (age ``j + 13``) is ``t(T - 15 - o_line[T] - j)``. Each line is fed
from an input buffer that holds the newest ``2R = 4`` words, ``t(T)`` to
``t(T - 3)``, and ``PHASE.LINE_OFFSET`` reads ``o_line``.

The offset follows ``f[T]``, the follower's whole-symbol position held in
window ``T`` (``o[13:10]`` read as a signed 4-bit number, 0 in the slave
role). ``lor_ted`` sends it, and the lines follow it four windows later, one
place per window:

``o_line[T+1] = o_line[T] + sgn(f[T-3] - o_line[T])``

A realignment therefore moves the lines at the edge into its shift window
``S``, and the estimate of ADC word ``S`` is the first to use the moved line.
Forward the offset goes up by one, so the lines hold for one symbol and the
incoming word waits in the buffer. Backward it goes down by one, and the lines
advance two places in one symbol from the buffer. Tap ``j`` then meets the
word one symbol older (forward) or younger than before, which is exactly what
moving every coefficient by one tap would give, so the estimate shows no
glitch. For example, after a forward realignment the estimate of ADC word
``S`` reads ``t(S - 3 - j)`` at tap ``j``, the same word that tap ``j`` read
for word ``S - 1``.

We move the lines because a coefficient then keeps its physical echo delay.
No coefficient crosses the head and tail boundary or falls off an end, so a
crossing straight back returns every estimate exactly and nothing needs to be
saved. The price is that the span of the taps moves with the offset. The AFE's
transmit-to-ADC latency (``interface.rst``) places the echo and NEXT onset at
least ``R`` taps after tap 0 at nominal, so at an offset of 2 the onset still
falls on tap 0 or later.

A start-up restart clears the follower, so with ``W`` the restart window
``f`` is 0 from window ``W + 1`` and the offset walks back to 0, one place per
window, from window ``W + 5`` on. We walk instead of jumping because every step is then a
hold or an advance by two, the same moves as a realignment, so the words in
the line are always contiguous and the buffer is never short of a word. The
state is AGC and the cancellers are being cleared, so the walk costs nothing.

Range of the line offset
~~~~~~~~~~~~~~~~~~~~~~~~

A crossing that would take ``f`` out of ``[-2, 2]`` is blocked. In an enabled
window ``T`` of the master role in which the follower would take a crossing
(a step is allowed, ``|d|`` passes the crossing threshold of the Output
follower subsection and the step changes
``o[13:10]``) and the new ``f`` lies outside ``[-2, 2]``, the follower does
not step and ``I[T+1] = I[T]``, while the loop limit clamps ``phi`` as usual.
The loop then rests at the edge of the range. ``b[T] = 1`` marks such a
window, whatever the other crossing inhibits of the follower say, and
``b[T] = 0`` in every other window and after reset.

``STATUS.LINE_BLOCK`` held in window ``T + 1`` is ``b[T]``, and the LINE_BLOCK
interrupt fires in window ``T`` when ``b[T-1]`` is set and ``b[T-2]`` is not.
When ``state[T]`` is AGC to export (1 to 6) and ``b[T]`` is set, window
``T + 1`` is a start-up restart window exactly like a failed export check
(``RESTARTS.STARTUP`` counts, the RESTART interrupt fires and every restart
clear applies), and this overrides any other transition at that edge. Before
data a block means that the loop wants a phase the cancellers cannot follow,
most often a reference pair that cannot train, so we start again from a
nominal line. In data, quiet and refresh a block only holds, because the link
is up.

Adaptation around a realignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The effective qualify ``Q_p[T]`` of every pair is low in the 43 windows from
``S - 2`` to ``S + 36 + M`` of every realignment (a counter reloaded at each
one, so two close realignments give the union). This skips the canceller
updates whose regressor and error straddle the line move (an update read in
a window from ``S`` to ``S + 12`` takes its regressor from the moved line and
its error from an ADC word of the old alignment), and every error whose FFE
window or DFE history holds the duplicate, the gap or the zero below. The line
move itself would not need the updates of ``S - 2`` and ``S - 1`` skipped.
They stay in the block so that no canceller write-back lands next to the move.
The MSE average and the impulse counters skip the errors held in the windows
in which the realignment holds ``Q`` low, since those errors are not the
channel's. An impulse in such a window is not counted and raises no IMPULSE
interrupt.

A coefficient window write to an echo or NEXT tap whose slot falls in window
``S - 2`` or ``S - 1`` is carried to the same slot of the next round, so it
still owns a write-back (see :ref:`coef-window`). No update port of a
canceller therefore carries a write in window ``S - 1`` or ``S``. Writes to
the FFE and DFE taps are served in their first slot, because the line move
does not concern them, and reads are served as usual.

Far-end path
~~~~~~~~~~~~

The word stream keeps one word per window, so index ``n`` always decides on
ADC word ``n - M``. A forward realignment samples words ``S - 1`` and ``S``
at nearly the same instant, so index ``n_w = S + M`` repeats the symbol of
index ``n_w - 1``. A backward realignment skips one symbol of the partner
between words ``S - 1`` and ``S``. In the FFE line the gap is closed behind
the main tap: at the edge into window ``S + 6 + M`` the positions up to ``M``
advance by one as usual, position ``M + 1`` takes 0 and the positions from
``M + 2`` on take the entry two places ahead, so the postcursor taps see the
zero in the place of the skipped symbol. We do not insert the zero ahead of
the main tap, because the main-tap position would then jump over a real word
and lose its symbol without a placeholder.

On the output side index ``n_w`` (held in window ``S + 9 + M``) is not written
into any deskew FIFO after a forward realignment, which makes a bubble of one
symbol time on all four outputs at the same strobe. After a backward
realignment every FIFO takes two entries at that edge: first an erasure
placeholder (soft value 0, decision 0, erasure 1) and then index ``n_w``.
Every other entry carries erasure 0. The FFE line and the output side carry
out a realignment that was sent before a start-up restart, because the
sampling instant has moved all the same.

Output reads
~~~~~~~~~~~~

Each FIFO holds ``D_p + 1`` entries after a window edge in steady state. The
read at a window edge takes place when every FIFO holds at least ``D_p + 1``
entries before it, and ``pcs_rx_valid_o`` is high in slot 0 of the window
that follows a read. When every FIFO still holds at least ``D_p + 2``
entries after a window edge with a read, a second read takes place at the
edge that ends slot 0, and ``pcs_rx_valid_o`` is high again in slot 1 with the next
symbol on every lane, held through slot 2. A read at an edge inside window
``T`` uses the pair map and polarity held in window ``T``, and in a window
without a read the outputs keep the last symbol read. A bubble therefore costs one
window without a read, and the surplus of a backward realignment leaves in
slot 1 of the next window, so repeated backward realignments never overflow
the one spare entry.

Reduced size
------------

The reduced set keeps every rule above with 32 echo taps (8 head taps, 11
lanes), 12 NEXT taps (4 lanes) and the full FFE and DFE. Per pair the echo
classes hold 11, 11 and 10 taps, so with the FFE each class has 16 taps and the
pair needs 4 engine lanes. Each NEXT canceller needs one. The transmit line
then has 45 ages. The reduced build is selected with ``+define+LOR_REDUCED``.

Start-up budget on the 100 m channel
------------------------------------

The sequencer leaves idle in window 1. The budget below has every phase at
its reset duration, which is the longest a start-up without a restart can
take, because the convergence thresholds can only end a phase earlier. The
DFE state can outlast its duration only after a move by -1 late in the
start-up (see Symbol alignment), and on the 100 m channel no pair moves. On
the 100 m channel only the echo phase reaches its reset threshold, after
about 9,000 windows, and the other phases run to their durations. A restart
after a failed export check starts the count again, so a start-up that
restarts misses the limit.

.. list-table::
   :header-rows: 1

   * - Phase
     - Windows
   * - AGC
     - 8,192
   * - Echo
     - 60,000
   * - FFE and timing
     - 100,000
   * - NEXT
     - 60,000
   * - DFE
     - 100,000
   * - Export
     - until the PCS announces data (2 windows in the closed-loop model)
   * - Total
     - 328,192 after idle, data from window 328,195 in the closed-loop
       model, against the limit of 400,000 symbols

The timing hold and its half-symbol steps do not lengthen the start-up,
because the FFE phase runs on its timer at this length. They take training
time from the FFE phase instead. On the 100 m channel of seed 1 the reference pair is released
about 6,000 windows into the FFE phase without a step, and the loop has
reached its crossing about 20,000 windows later. With the partner 100 ppm
off in the slave role the release comes later (see :ref:`slave-loop`), but
the FFE phase still runs on its timer.

Link budget
-----------

The slicer SNR is the PAM-16 power at the slicer, ``64^2 * 85`` soft units
squared, over the mean squared data-mode error. The partner's precoder
reduces every symbol modulo 2048, so every level has a neighbour on both
sides and a symbol is wrong when ``|e| >= 64``. With a Gaussian error the
symbol error rate is ``2 Q(sqrt(SNR / 85))``. We ask for at most one error in
10^4 symbols per pair before the PCS's own code, which keeps the
decision-directed loops on correct decisions and leaves the outer code its
margin, so the slicer SNR must be at least 31.1 dB on every pair.

The table gives the SNR that the structure can reach (``dv/targets/bound.py``).
The bound is the MMSE solution of the 16-tap FFE with the main tap fixed at
tap 4, the reference pair's tap 3 pinned and an ideal 24-tap DFE. It counts
channel noise, ADC quantization, the echo and NEXT beyond the canceller spans,
the canceller coefficient formats and the FFE input LSB. The phase is the one
the timing loop settles at with ``TED_CTRL.TARGET`` at its reset value. The
figure is the worst pair over channel seeds 1 to 3, with the default pair
spread and with the other pairs half a symbol behind the reference pair. A
pair other than the reference pair is counted with the better of its two
symbol alignments.

.. list-table::
   :header-rows: 1

   * - Length
     - Bound, pair spread
     - Bound, half-symbol skew
     - Needed
   * - 1 m
     - 47.5 dB
     - 47.5 dB
     - 31.1 dB
   * - 30 m
     - 43.5 dB
     - 43.5 dB
     - 31.1 dB
   * - 100 m
     - 33.5 dB
     - 34.9 dB
     - 31.1 dB

The reference pair sets every row except the 100 m spread row, where pair 2
of seed 3 is the worst. A ``TARGET`` of 8 places the phase where the first
precursor rises about twice as fast as at 3, which costs 8 dB at 1 m, 3 dB at
30 m and 0.6 dB at 100 m against the best phase of the reference pair, but
keeps the loop from following the small residual precursor of an FFE that is
still converging. One sampling phase for all four pairs therefore meets the
need at every length, provided each pair takes its better alignment (see
:ref:`symbol-alignment`). The alignment whose cursor is the largest sample is
not always that one. With the other pairs half a symbol behind, it gives 25
to 26 dB at 1 m against 49 dB for the neighbouring alignment, and two pairs
of the 30 m channel of seed 3 with the pair spread reach only 24 dB on it.
