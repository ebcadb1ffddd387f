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

Every stream of an index below 0 is zero: the transmit and FFE lines reset to
zero, the estimates held in windows 0 to 3 are zero and the slicer runs on
``s = 0`` for the indices before 0, whose errors are never qualified. Loop
state and the sequencer move only at window edges that end a window, so
``state[0]`` is idle and every loop value held in window 0 is its reset
value. The gain is the one exception, since it loads ``GAIN_INIT`` at the
edge before window 0 (see Front-end loops).

``SKEW`` and ``CTRL.REF_PAIR`` must only be written while the sequencer is
idle. The data switch takes each pair's depth from the window of the
announcement.

Latency table
~~~~~~~~~~~~~

The table gives, for the symbol with index ``n`` (the ADC word ``adc(n)``), the
window in which each value is held.

.. list-table::
   :header-rows: 1

   * - Value
     - Held in window
     - Notes
   * - ``adc(n)``, transmit word ``t(n)`` at delay-line age 0
     - ``n``
     - Line age ``a`` in window ``T`` holds ``t(T - a)``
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
     - ``n + 11 + d_p``
     - ``d_p`` is the pair's programmed deskew depth
   * - Phase and PGA codes
     - ``T``
     - The AFE applies them to ``adc(T + 4)``

Index ``n`` is decided in window ``n + 9``, and its cursor is ADC word
``n - 4`` (the FFE main tap). A phase step that the timing loop takes from
that decision reaches the ADC word 18 symbols after the cursor word, which
is under the 20-symbol limit of the architecture. The cursor word to PCS
output is 15 to 27 symbols.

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

``E = sum_{j<32} h_j t_p(n-j) + 2^2 sum_{32<=j<224} h_j t_p(n-j)``

where ``h_j`` is the stated coefficient, and ``ec_p(n) = sat(E, 27)``. Lane 10
holds two head taps and one tail tap. The exact sum fits 33 bits, and no
intermediate sum may wrap.

NEXT canceller ``c = 3 p + i`` (``i = 0, 1, 2``) cancels in receive pair ``p``
the crosstalk of aggressor pair ``a``, the ``i``-th of the other three pairs in
ascending order (for pair 1 these are 0, 2 and 3). Its estimate is
``nx_c(n) = sat(2^2 sum_{j<48} m_j t_a(n-j), 27)``.

The transmit delay line of each pair is held once in ``lor_afe_if`` with
``224 + 13 = 237`` ages, because the LMS engine reads tap ``j``'s regressor at
age ``j + 13``. The 13 is the error latency of 9 windows plus the FFE main tap
``M = 4``, since the error of index ``n`` belongs to ADC word ``n - M``.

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
changed by the LMS engine.

The RTL takes ``M`` from ``FfeMainTap`` in ``lor_pkg`` and the precursor from
``FfeMainTap - 1``, so ``M`` can be moved (from 1 to 15) by that one constant.
The regressor age of the cancellers and the transmit line depth follow from it,
while the latency table does not change.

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
Adaptation around a realignment).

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
     - ``t_p(T - 13 - j)``
     - ``c + rnd(e t, mu_p) - L(c)``
   * - NEXT tap ``j``, victim ``p``, aggressor ``a``
     - ``t_a(T - 13 - j)``
     - ``c + rnd(e t, mu_p) - L(c)``
   * - FFE tap ``k`` of pair ``p``
     - ``xf_p(T - 9 - k)``
     - ``c - rnd(e xf, mu) - L(c)``
   * - DFE tap ``k`` of pair ``p``
     - ``a_p(T - 9 - k)``
     - ``c + rnd(4 e a, mu) - L(c)``

``L(c) = tz(c, lambda)`` when ``lambda > 0`` and 0 when ``lambda = 0``. The
result is saturated to the register width (stated width plus 8). The echo head
and tail are separate groups with their own ``mu`` and ``lambda``. The DFE
regressor enters as ``4 a``, so an update moves a tap by
``e a 2^-(8 + mu)`` soft units before rounding.

The DFE regressor is entry ``k`` of the decision history as the slicer holds
it for index ``T - 9``. That equals ``a_p(T - 9 - k)`` while every index in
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
``W + 3`` with ``R mod 4 = 0``. The three windows of margin let a canceller
shift that was sent before the restart (its new code held in ``W`` at the
latest, so the shift edge ends ``W + 3`` at the latest) take place before the
first clear write lands. In window ``T`` of the clear round every tap of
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
``PAIR_MAP.LANE_i`` as held in the request cycle. Polarity does not change a
DFE tap. Every other address in the window is unmapped.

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
direction, ``CTRL.REF_PAIR`` and ``PAIR_MAP`` are taken in cycle ``A``, and
the engine decodes the request in the two cycles that follow.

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

In the master role a write passes over a slot that lies in window ``S - 2``
or ``S - 1`` of a realignment (see Adaptation around a realignment), because
its write-back would land next to the canceller shift. Its cycle ``M`` is then
the same slot one round later, in window ``S + 2`` or ``S + 3``, and the write
ends by ``A + 29``. Realignments are at least 19 windows apart, so a write
waits at most one round. Reads are served in the first slot as usual.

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
The loop runs while enabled (the sequencer state has reached
``LOOP_START.TED``), released (below) and ``Q_r[T]`` is set:

* ``I[T+1] = sat(I[T] + rs(ted, KI), 32)``
* ``phi[T+1] = (phi[T] + rs(ted, KP) + rs(I[T], 8)) mod 2^28``

The shifts round half away from zero, because a floor takes half an LSB
from ``I`` in every window. The integrator then balances only where the mean
of ``ted`` is ``2^(KI - 1)``, which at ``KI = 12`` and ``TARGET = 8`` asks for
a first precursor of -8/2048 of the cursor. No phase gives that, so the loop
would walk early for good.

The phase code held in window ``T`` is bits 23 to 14 of ``phi[T]``, and bits
27 to 24 count whole symbols. In the restart window of a
start-up restart (see Sequencer) the loop does not run, and ``I`` and ``phi``
are 0 from the next window on. In the slave role the code wraps freely and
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
held in window ``T``. The loop runs in window ``T`` only when ``L`` is 0 or
``rel[T]`` is set. Once released it stays released, through data mode and a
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
  ``phi[T+1] = (phi[T] + 2^23) mod 2^28`` and ``h[T+1] = 0``,
* else ``h[T+1] = min(h[T] + 1, 65535)``.

``h`` keeps its value in every other window. ``rel`` and ``h`` are 0 after
reset and from the window after a restart window on.
A pair that trains slowly at a usable phase falls below ``2^(L + 1)`` (3 dB
above the release level) within a few thousand windows and is never
stepped, while a pair that cannot train stays near 49 dB at 1 m and 51 dB at
100 m (channel seed 1, register reset values).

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
converged. At the end of the DFE phase the sequencer either exports or starts
again from AGC.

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
     - after ``DURATION_DFE`` or on convergence, to export or AGC
   * - export
     - training
     - all but DFE (frozen)
     - PCS data announcement
   * - data
     - data per pair
     - all but DFE
     - low-power request or MSE alarm

A group is enabled in window ``T`` when ``state[T]`` is from 2 to 7 and at or
after the group's start state (``GROUP.START``), the group is not frozen by its
register, and for the DFE the state is before export. Its shift is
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
under a running phase ends it at the next edge. Clearing ``CTRL.START`` after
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
windows unless its duration is shorter.

When the DFE phase ends in window ``T``, by either rule, the state held in
window ``T + 1`` is export if ``MSE_THRESH_DATA`` is 0 or
``MSE_p[T] < MSE_THRESH_DATA`` for every pair. Otherwise the start-up
restarts from AGC, as described next.

Start-up restart
~~~~~~~~~~~~~~~~

A failed export check makes window ``T + 1`` the *restart window*. Its state
is AGC, ``RESTARTS.STARTUP`` counts up (saturating at 65535) and the RESTART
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
     - ``G`` to ``GAIN_INIT * 256``, ``W`` to 0, PGA codes to 32, AGC
       block counter and ``m`` to 0
     - window ``T + 2``
   * - ``lor_ted``
     - ``I`` and ``phi`` to 0
     - window ``T + 2``

So the front end and the timing loop clear at the edge that ends the restart
window. The slicer needs nothing, because AGC is a residual-mode state. The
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
gain, BLW, PGA codes and timing loop state are all kept (there is no restart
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

Export and data switch
~~~~~~~~~~~~~~~~~~~~~~

.. _data-switch:

In export the DFE is frozen and ``STATUS.EXPORT_READY`` and its interrupt are
raised. The PCS then pulses ``pcs_data_start_i`` when the first precoded symbol
will be the PCS output held in window ``T_a + 32``, where ``T_a`` is the window
in which the pulse is sampled. The state is data from window ``T_a + 1``.
Physical pair ``p`` slices in data mode from index
``n_p = T_a + 32 - 11 - d_p`` on, and the errors of indices ``n_p`` to
``n_p + 23`` are not qualified. In the master role the pulse must not be
sampled in the first 32 windows of the export state, because a realignment
taken before export can still move the symbol that ``T_a + 32`` names, and
the follower takes no crossing from export until the switch is done (see
:ref:`master-role`).

Quiet and refresh
~~~~~~~~~~~~~~~~~

In data, ``pcs_lpi_i`` high moves to quiet, where every loop, the leak, the
monitor average and every LMS update hold and qualify is low. When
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
     - ``j * TAP_LENGTH`` (24 bits)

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

Each pair's soft value, decision and erasure bit enter a deskew FIFO that
delays them by ``d_p`` windows (``SKEW``, 0 to 12). The four FIFOs are read
together once every one holds its programmed depth, and ``pcs_rx_valid_o`` is
asserted from window ``11 + max(d_p)`` on. Logical lane ``i`` then takes
physical pair ``PAIR_MAP.LANE_i`` and, when ``PAIR_MAP.POL_i`` is set, negates
soft value and decision (the soft value saturates at 8191, the decision needs
no saturation). The output held in window ``T`` uses the pair map, polarity
and ``SKEW`` held in window ``T - 1``. Before the first read, and whenever the
clamped ``SKEW`` of a pair changes, each pair realigns to its newest
``d_p + 1`` entries, so a change takes effect at once and symbols may repeat
or be skipped at that point.

.. _master-role:

Master role
-----------

In the master role (``CTRL.ROLE_MASTER``, written only while the sequencer is
idle) the link partner is loop-timed to us, so the code steers only the ADC
sampling phase against our own transmit grid. Every code step then moves the
sampled echo, so the code must not dither, and a change of the whole-symbol
part moves every canceller by one tap. The loop equations of the Timing loop
section still compute ``I`` and ``phi``, and an output follower sits between
``phi`` and the AFE.

Output follower
~~~~~~~~~~~~~~~

The follower holds a 14-bit position ``o`` (bits 13 to 10 whole symbols,
bits 9 to 0 the code). With ``u = phi[27:14]`` and
``d = (u - o) mod 2^14`` read as a signed 14-bit number, in every window ``T``
in which the loop is enabled (the state has reached ``LOOP_START.TED``):

* a step is allowed when the hold counter is 0 and, once
  ``STATUS.PHASE_ACQUIRED`` is held, at least ``max(TED_CTRL.SLEW, 1)``
  windows have passed since the previous step (``T - T_step >= SLEW``).
  Before acquisition a step is allowed in every window, so the follower
  catches up with the loop quickly and the slew limit keeps the code still
  in steady state;
* an up step (``o + 1``) is taken when ``d > DEADBAND`` and a down step
  (``o - 1``) when ``d < -DEADBAND``, both modulo 2^14;
* a step that changes bits 13 to 10 of ``o`` is a *crossing*. It needs
  ``|d| > DEADBAND + 16`` in place of ``|d| > DEADBAND``, which gives the
  boundary a hysteresis of 33 codes plus twice the deadband, and it loads the
  hold counter with 18. The hold counter counts down by one in every enabled
  window;
* no crossing is taken while the state is export, in the first 64 windows of
  the data state (windows ``T_a + 1`` to ``T_a + 64``, counted from the
  announcement whatever the state in them), while a cable diagnostics search
  is busy (``STATUS.DIAG_BUSY`` held in window ``T``), or while the
  ``FREEZE`` bit of ``GROUP_EC_HEAD``, ``GROUP_EC_TAIL`` or ``GROUP_NEXT``
  is set. The follower then waits at the boundary code and the other steps
  go on.

The slew timer counts enabled windows only, so ``T - T_step`` leaves out the
windows in which the loop was disabled. It saturates at 255. The step of
window ``T`` is held from window ``T + 1``, and the phase code held in window
``T`` is ``o[9:0]``. A crossing whose new position is held in
window ``C`` is a *realignment* with shift window ``S = C + 4``, the first
window whose ADC word carries the new alignment. It is *forward* for an up
step (the code wraps from 1023 to 0) and *backward* for a down step. The
code holds for 18 enabled windows after a crossing, one more than the latest
consumer of a realignment (the output side at ``C + 17``), so no unit ever
has two realignments in flight at its own point of action. ``o``, the slew
timer and the hold counter reset to 0. A start-up restart clears ``o`` and
the slew timer like ``phi`` and loads the hold counter with 18, so no crossing
can reach the clear round. All three keep their values while the loop is
disabled and in the slave role. The clear of a restart is not a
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
clamps, ``I`` keeps its value, so the integrator cannot wind up while the
follower catches up. A half-symbol step of the Hold subsection is not
clamped, since the loop does not run then, and the follower walks to it one
code per window and may cross on the way.

Acquisition
~~~~~~~~~~~

An acquisition counter counts the consecutive enabled windows with
``|d| <= DEADBAND``, saturating at ``TED_ACQUIRE``, and clears on any other
enabled window. When it reaches a nonzero ``TED_ACQUIRE``, ``STATUS.PHASE_ACQUIRED``
sets and the integrator ``I`` holds its value, since the partner has no
frequency offset to track. The proportional path keeps running. The bit
clears only on a start-up restart, when the loop is disabled, and in the
slave role, where it is always 0.

In terms of windows, with the count ``a[T]``, an enabled window ``T`` in the
master role gives ``a[T+1] = min(a[T] + 1, TED_ACQUIRE)`` when
``|d| <= DEADBAND`` and 0 otherwise, and every other window keeps the count,
like the follower's other state. The bit is held in window
``T + 1`` when window ``T`` is enabled in the master role and the bit is held
in window ``T`` or ``a[T+1]`` equals a nonzero ``TED_ACQUIRE``. ``I`` holds
(``I[T+1] = I[T]``) in every window ``T`` that holds the bit. A start-up
restart clears the count like ``phi``.

Canceller shift
~~~~~~~~~~~~~~~

Every echo and NEXT canceller moves its coefficients by one tap at the edge
that ends window ``S - 1``, so the lanes read the moved set from window ``S``
on and the estimate of ADC word ``S`` already uses it. A forward realignment
samples one symbol earlier against the transmit grid, so tap ``j`` takes the
register of tap ``j - 1``. A backward realignment does the opposite. The
register of a tap that crosses the head and tail boundary of an echo canceller
is converted. Forward, tap 32 takes ``sat(c_31 >> 2, 20)`` and the canceller
keeps the old ``c_31`` as its boundary guard (26 bits). Backward, tap 31 takes
the boundary guard when the realignment restores and ``c_32`` still equals
``sat(guard >> 2, 20)``, and ``c_32 << 2`` otherwise, so a tail tap that has
adapted or been written since the forward shift is never overridden. Taps 31
and 32 stand for the last head tap
and the first tail tap, so the reduced size uses taps 7 and 8.

The register that leaves the line (the last tap forward, tap 0 backward) is
kept as the end guard of the canceller. The place that empties (tap 0
forward, the last tap backward) takes the end guard when the realignment
restores and 0 otherwise. A realignment *restores* when the previous one went
the other way, no start-up restart came between them and the restore timer is
below 1023 in the window that takes the crossing, so a crossing straight back
returns every coefficient exactly. The restore timer is held at 0 in window
``C`` of every realignment and counts up by one in every enabled window,
saturating at 1023. Reset and a start-up restart set it to 1023, and it keeps
its value while the loop is disabled. ``lor_ted`` sends the direction and the
restore flag with the realignment.

The timer keeps a stale guard out of the line. The guards do not adapt, so a
guard taken in training can be far from the tap it would replace when a
data-mode crossing comes thousands of windows later. On the 1 m channel a
guard taken in the FFE phase was about 1,500 off in echo tap 0, whose true
value after a forward realignment is close to 0, and restoring it raised the
residual echo of every pair from about 3 to about 11 ADC LSB rms. A crossing
straight back takes the 18 hold windows and a walk of about
``2 (DEADBAND + 17)`` codes, well inside the timer before acquisition and with
``SLEW`` up to about 24 after it.

Adaptation around a realignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The effective qualify ``Q_p[T]`` of every pair is low in the 43 windows from
``S - 2`` to ``S + 36 + M`` of every realignment (a counter reloaded at each
one, so two close realignments give the union). This skips the updates whose write-back would land
at or after the shift edge, the canceller updates whose error belongs to an
ADC word of the old alignment, and every error whose FFE window or DFE
history holds the duplicate, the gap or the zero below. A coefficient window
write whose tap slot falls in window ``S - 2`` or ``S - 1`` is carried to
the same slot of the next round, so it still owns a write-back (see
:ref:`coef-window`). Reads are served as usual. No update port of a
canceller therefore carries a write in window ``S - 1`` or ``S``. The MSE
average and the impulse counters skip the errors held in the windows in which
the realignment holds ``Q`` low, since those errors are not the channel's. An
impulse in such a window is not counted and raises no IMPULSE interrupt.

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

Each FIFO holds ``d_p + 1`` entries after a window edge in steady state. The
read at a window edge takes place when every FIFO holds at least ``d_p + 1``
entries before it, and ``pcs_rx_valid_o`` is high in slot 0 of the window
that follows a read. When every FIFO still holds at least ``d_p + 2``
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

The sequencer leaves idle in window 1, and with the MSE thresholds at their
reset value of 0 every phase runs for its full duration. The budget below uses
the register reset values.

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
because the phases run on their timers. They take training time from the FFE
phase instead. On the 100 m channel of seed 1 the reference pair is released
about 6,000 windows into the FFE phase without a step, and the loop has
reached its crossing about 20,000 windows later.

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
need at every length, provided each pair locks to its better symbol. On the
symbol with the largest sample it does not always: two pairs of the 30 m
channel of seed 3 then reach only 24 dB.
