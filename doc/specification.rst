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
is also the edge that captures word ``n + 1``. The two cycles before the first
strobe belong to no window. The round phase of window ``T`` is
``q = T mod 4``.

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

ADC word to decision is 9 symbols and ADC word to PCS output is 11 to 23
symbols, so the timing loop delay stays under the 20-symbol limit of the
architecture.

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
     - stated LSB = 2^4 EST per TX LSB (``k = 4``)
   * - NEXT coefficient, register
     - 14 + 8 guard
     - stated LSB = 2^2 EST per TX LSB
   * - Canceller estimate
     - 27
     - 1 EST
   * - FFE input ``xf``
     - 10
     - 1 ADC LSB at unity gain
   * - FFE coefficient, register
     - 14 + 8 guard
     - stated LSB = 2^-12
   * - FFE output, soft value ``s``
     - 14
     - 1/8 FFE input LSB (one soft unit)
   * - DFE coefficient, register
     - 12 + 8 guard
     - stated LSB = 1 soft unit
   * - Error ``e``
     - 14
     - 1 soft unit
   * - Digital gain ``g``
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

``E = sum_{j<32} h_j t_p(n-j) + 2^4 sum_{32<=j<224} h_j t_p(n-j)``

where ``h_j`` is the stated coefficient, and ``ec_p(n) = sat(E, 27)``. Lane 10
holds two head taps and one tail tap. The exact sum fits 34 bits, and no
intermediate sum may wrap.

NEXT canceller ``c = 3 p + i`` (``i = 0, 1, 2``) cancels in receive pair ``p``
the crosstalk of aggressor pair ``a``, the ``i``-th of the other three pairs in
ascending order (for pair 1 these are 0, 2 and 3). Its estimate is
``nx_c(n) = sat(2^2 sum_{j<48} m_j t_a(n-j), 27)``.

The transmit delay line of each pair is held once in ``lor_afe_if`` with
``224 + 11 = 235`` ages, because the LMS engine reads tap ``j``'s regressor at
age ``j + 11``.

Summing junction and digital gain
---------------------------------

For pair ``p``, with the BLW estimate ``w_p`` in EST:

``r = adc(n) * 2^15 - ec_p(n) - nx_{3p}(n) - nx_{3p+1}(n) - nx_{3p+2}(n) - w_p``

which is exact in 30 bits. Then ``r4 = rnd(r, 11)`` (19 bits, four fractional
ADC bits) and

``xf(n) = sat(rnd(r4 * g_p, 12), 10)``.

At ``g = 256`` (1.0) one FFE input LSB is one ADC LSB.

FFE
---

``y(n) = sum_{k=0}^{15} f_k xf(n - k)`` with stated coefficients ``f_k``, exact
in 28 bits, and ``s(n) = sat(rnd(y, 9), 14)``.

Tap 2 is the main tap and is fixed at 4096 (1.0). Tap 1 is the first
precursor. On the timing reference pair (``CTRL.REF_PAIR``) tap 1 is pinned at
zero, so the sampling phase is set by the timing loop alone on that pair. On
the other three pairs tap 1 adapts, so their FFEs can absorb a fractional
skew between pairs. Fixed and pinned taps are never changed by the LMS engine.

Slicer
------

The slicer mode of pair ``p`` for index ``n`` follows the sequencer state held
in window ``n + 8``: residual in idle, AGC and echo, training from the FFE
phase to export, and data in the data state for ``n >= n_p`` (see
:ref:`data-switch`), training before that.

Residual mode:
  ``z = s``, decision 0, ``e = s``, ``v = 0``, ``x = 0``, soft output ``s``.

Training mode (PAM-2 with the DFE):
  ``P = sum_{k=1}^{24} b_k a(n - k)`` with stated taps ``b_k`` and past
  decisions ``a = +1`` or ``-1``. ``z = s - P`` (17 bits). ``a(n) = +1`` when
  ``z >= 0``, else ``-1``. ``e = sat(z - 512 a(n), 14)``, ``v = 512 a(n)``,
  ``x = v``, decision ``8 a(n)`` in level units, soft output ``sat(z, 14)``.

Data mode (PAM-16 modulo slicer, DFE feedback off):
  ``sr`` is bits 10 to 0 of ``s`` read as a signed 11-bit number, which is
  ``s`` reduced modulo 2048 into ``[-1024, 1024)``. The decision is
  ``d = 128 floor(sr / 128) + 64``, one of the sixteen odd multiples of 64 from
  -960 to 960. ``e = sr - d``, ``v = s - sr + d`` (the unreduced decision),
  decision ``d / 64`` in level units, soft output ``sr``.

  The channel-input symbol is rebuilt from the frozen taps:
  ``x(n) = sat(v(n) - rnd(sum_{k=1}^{24} b_k x(n - k), 9), 14)``. The history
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
quiet or refresh.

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
     - ``t_p(T - 11 - j)``
     - ``c + rnd(e t, mu) - L(c)``
   * - NEXT tap ``j``, victim ``p``, aggressor ``a``
     - ``t_a(T - 11 - j)``
     - ``c + rnd(e t, mu) - L(c)``
   * - FFE tap ``k`` of pair ``p``
     - ``xf_p(T - 9 - k)``
     - ``c - rnd(e xf, mu) - L(c)``
   * - DFE tap ``k`` of pair ``p``
     - ``a_p(T - 9 - k)``
     - ``c + rnd(e a, mu) - L(c)``

``L(c) = tz(c, lambda)`` when ``lambda > 0`` and 0 when ``lambda = 0``. The
result is saturated to the register width (stated width plus 8). The echo head
and tail are separate groups with their own ``mu`` and ``lambda``.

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
``lambda``, ``Q`` and ``CTRL.REF_PAIR`` held in the read window ``T``, and
makes no update in cycles outside a window.
The engine returns one write word and a write enable per lane three cycles
later, which is the same slot one window later. The owner writes the tap that
it presented three cycles before, so the write lands at the edge ending slot
``s`` of window ``T + 1`` and the lane reads the new value from window
``T + 2``.

Timing loop
-----------

The detector runs on the reference pair ``r`` only:

``ted[T] = s_r(T - 9) x_r(T - 10) - s_r(T - 10) x_r(T - 9)`` (28 bits),

where ``x`` is the training decision ``512 a`` or the rebuilt data symbol. The
loop runs while enabled (the sequencer state has reached ``LOOP_START.TED``)
and ``Q_r[T]`` is set:

* ``I[T+1] = sat(I[T] + (ted >> KI), 32)``
* ``phi[T+1] = (phi[T] + (ted >> KP) + (I[T] >> 8)) mod 2^28``

with floor shifts. The phase code held in window ``T`` is bits 23 to 14 of
``phi[T]``, and bits 27 to 24 count whole symbols. In the slave role the code
wraps freely and the AFE builds the PHY clock from it. The master-role slew
limit, deadband and realignment are specified in :ref:`master-role`.

Front-end loops
---------------

AGC
  Runs in the AGC state. Per pair, ``m = max(m, |adc(T)|)`` every window. At
  the end of each block of 256 windows, counted from entry into the state, the
  PGA code steps down by one (not below 0) when ``m >= AGC.HIGH``, up by one
  (not above 63) when ``m < AGC.LOW``, and ``m`` clears. The code resets to 32.
  When both thresholds are met (``LOW > HIGH``) the step down wins. Leaving
  the AGC state clears the block counter and ``m``.

Digital gain
  ``G[T+1] = clamp(G[T] - ((e v) >> GAIN_SHIFT), 0, 2^24 - 1)`` with
  ``e = e_p(T - 9)``, ``v = v_p(T - 9)``, while enabled and ``Q_p[T]``.
  ``g = G >> 8``. ``G`` is loaded with ``GAIN_INIT * 256`` at every window
  edge, the one before window 0 included, at which the sequencer is idle.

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
Each timed phase lasts its programmed number of windows and then moves on.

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
     - after ``DURATION_ECHO``
   * - FFE and timing
     - training
     - echo, FFE, timing, gain, BLW
     - after ``DURATION_FFE``
   * - NEXT
     - training
     - adds NEXT
     - after ``DURATION_NEXT``
   * - DFE
     - training
     - adds DFE
     - after ``DURATION_DFE``
   * - export
     - training
     - all but DFE (frozen)
     - PCS data announcement
   * - data
     - data per pair
     - all but DFE
     - low-power request

A group is enabled in window ``T`` when ``state[T]`` is from 2 to 7 and at or
after the group's start state (``GROUP.START``), the group is not frozen by its
register, and for the DFE the state is before export. Its shift is
``MU_ACQ`` in its start state and ``MU_TRACK`` in later states. The gain, BLW
and timing loops use ``LOOP_START`` in the same way. Every group keeps adapting
decision-directed after its start, because residual-mode echo training alone
only reaches the far-end level.

The state held in window ``T + 1`` follows from the state, counter and inputs
held in window ``T``. The phase counter restarts at 0 on every state change and
a phase of duration ``D`` occupies exactly ``D`` windows (a duration of 0 acts
as 1). A phase ends at the first edge where the count plus one reaches the
duration held in that window, so a duration shortened under a running phase
ends it at the next edge. Clearing ``CTRL.START`` after idle has no effect.
Refresh ignores ``pcs_lpi_i`` and always lasts ``DURATION_REFRESH`` windows,
so a request still high at its end moves straight back to quiet.

Export and data switch
~~~~~~~~~~~~~~~~~~~~~~

.. _data-switch:

In export the DFE is frozen and ``STATUS.EXPORT_READY`` and its interrupt are
raised. The PCS then pulses ``pcs_data_start_i`` when the first precoded symbol
will be the PCS output held in window ``T_a + 32``, where ``T_a`` is the window
in which the pulse is sampled. The state is data from window ``T_a + 1``.
Physical pair ``p`` slices in data mode from index
``n_p = T_a + 32 - 11 - d_p`` on, and the errors of indices ``n_p`` to
``n_p + 23`` are not qualified.

Quiet and refresh
~~~~~~~~~~~~~~~~~

In data, ``pcs_lpi_i`` high moves to quiet, where every loop, the leak, the
monitor average and every LMS update hold and qualify is low. When
``pcs_lpi_i`` falls the state moves to refresh for ``DURATION_REFRESH``
windows, still holding, and then back to data.

Monitor
-------

``A[T+1] = min(A[T] - (A[T] >> MSE_SHIFT) + e_p(T - 9)^2, 2^40 - 1)``,
updated while the state is from AGC to data and the index is valid.
``MSE_p`` held in window ``T`` reads ``min(A[T] >> MSE_SHIFT, 2^32 - 1)`` with
the ``MSE_SHIFT`` held in that window, in soft units squared.

Cable diagnostics (not built yet) will stream one echo coefficient per cycle
past a comparator, from a programmable first tap that skips the hybrid
response up to tap 223, across both banks. A head tap's stated value and a
tail tap's stated value times 16 are compared on the same scale, so a fault
at 10 m (about tap 20, in the head bank) is found as well as one in the tail.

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

In the master role the code steers only the ADC phase against the transmit
grid. The loop then has a slew limit of one code per 64 windows and a deadband
of 2 codes, and the integrator is held once the phase has been acquired. When
the whole-symbol part of the phase changes, all sixteen cancellers shift their
coefficients by one tap at the window whose ADC word first carries the new
alignment. A backward wrap writes an erasure placeholder and a real symbol into
a pair's deskew FIFO in one window, so the output side then sends the surplus
symbol with a second ``pcs_rx_valid_o`` pulse in slot 1 of a later window and
every FIFO returns to its programmed depth. Repeated wraps in the same
direction therefore never overflow the one spare entry. These rules are not
built yet (see the README's known issues).

Reduced size
------------

The reduced set keeps every rule above with 32 echo taps (8 head taps, 11
lanes), 12 NEXT taps (4 lanes) and the full FFE and DFE. Per pair the echo
classes hold 11, 11 and 10 taps, so with the FFE each class has 16 taps and the
pair needs 4 engine lanes. Each NEXT canceller needs one. The transmit line
then has 43 ages. The reduced build is selected with ``+define+LOR_REDUCED``.

Start-up budget on the 100 m channel
------------------------------------

.. list-table::
   :header-rows: 1

   * - Phase
     - Windows (reset value)
   * - AGC
     - 8,192
   * - Echo
     - 120,000
   * - FFE and timing
     - 80,000
   * - NEXT
     - 60,000
   * - DFE
     - 60,000
   * - Export until data
     - 64 after the PCS announcement
   * - Total
     - 328,256, against the limit of 400,000 symbols
