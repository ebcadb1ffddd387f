Lorient-EC interface
====================

The block has one clock, ``clk``, at 600 MHz, and one asynchronous active-low
reset, ``rst_n``. APB4 runs on ``clk``. Times below are in windows as defined
in ``specification.rst``: window ``n`` is the three cycles that follow the
capture of word ``n``, and its last cycle is the strobe cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released through a synchronizer
   * - ``afe_strobe_o``
     - out
     - 1
     - High one cycle in three, low in reset. ADC words are sampled at the
       edge that ends this cycle
   * - ``afe_adc_i``
     - in
     - 4 x 11
     - ADC words, pair 0 in the low bits, sampled with the strobe
   * - ``afe_pga_code_o``
     - out
     - 4 x 6
     - PGA code per pair, reset 32, applied by the AFE to the word sampled
       four windows later
   * - ``afe_phase_code_o``
     - out
     - 10
     - Sampling phase, 1/1024 UI, applied to the word sampled four windows
       later. A larger code samples later. In the slave role the AFE builds
       the PHY clock from it and takes a wrap of the code the short way
       round. In the master role word ``n`` is sampled ``code / 1024`` UI
       after its own strobe on the transmit grid, so a wrap from 1023 to 0
       samples two words at nearly the same instant and a wrap from 0 to
       1023 leaves one symbol of the partner unsampled
   * - ``afe_role_master_o``
     - out
     - 1
     - Role, from the configuration copy of ``CTRL.ROLE_MASTER``, so it
       changes in the window in which the write takes effect
   * - ``pcs_tx_i``
     - in
     - 4 x 10
     - Transmit reference words, sampled with the strobe
   * - ``pcs_rx_soft_o``
     - out
     - 4 x 14
     - Soft symbol per logical lane, soft units, held until the next read
   * - ``pcs_rx_dec_o``
     - out
     - 4 x 5
     - Decision per logical lane in level units (odd -15 to 15 in data mode,
       +8 or -8 in training, 0 in residual mode)
   * - ``pcs_rx_erasure_o``
     - out
     - 4
     - Erasure flag per logical lane, set on the placeholder of a symbol lost
       in a backward realignment (master role)
   * - ``pcs_rx_valid_o``
     - out
     - 1
     - High in slot 0 of every window that carries a new output symbol, and
       in slot 1 when a second symbol follows after a backward realignment
   * - ``pcs_seq_state_o``
     - out
     - 4
     - Sequencer state (idle 0 to refresh 9)
   * - ``pcs_tx_mode_o``
     - out
     - 2
     - Transmit mode the PCS must use: 0 silence (idle), 1 PAM-2 training
       (AGC to export), 2 data (data, quiet and refresh)
   * - ``pcs_lpi_i``
     - in
     - 1
     - Low-power request, sampled with the strobe
   * - ``pcs_data_start_i``
     - in
     - 1
     - Data-mode announcement, sampled with the strobe, acted on in export.
       In the master role it must not be sampled in the first 32 windows of
       the export state
   * - ``paddr_i``
     - in
     - 16
     - APB4 address (byte address, word aligned)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 controls
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - Byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Accepted and ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data
   * - ``pready_o``
     - out
     - 1
     - Low while ``lor_csr`` is in reset and while a coefficient window
       access waits for ``lor_lms``, otherwise high (zero wait states)
   * - ``pslverr_o``
     - out
     - 1
     - Error response
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)`` registered, so it
       follows a change of either register by one cycle

Multi-pair ports are packed vectors with pair (or lane) 0 in the least
significant bits.

The AFE's transmit-to-ADC latency must be at least 4 symbols (20 ns). The echo
and NEXT of the transmit word sampled at strobe ``m`` must start at least
4 UI after the instant at which ADC word ``m`` is sampled with the phase code
at 0. The cancellers read the transmit line with a look-ahead of two words, so
at nominal line offset this places the onset at canceller tap 2 or later, and
at the largest offset of +2 still at tap 0 or later. The latency must also be
at most 5 symbols, because the echo of the far end of a 100 m cable arrives
about 202 symbols after launch and each further symbol of latency pushes more
of it past the last of the 224 taps. Note that even at 4 symbols the tail of
that echo is not all inside the span. On the 100 m channel of the testbench
it is 30 to 37 dB under the far-end signal past tap 223, and about 280 taps
would be needed to take it 41 dB under. The channel model of the testbench
uses 5 symbols.

In the slave role the AFE builds the PHY clock from the phase code and must
take every code change the short way round. The one change of exactly half a
symbol (512 codes), which the timing loop's half-symbol search makes while it
is held, is taken toward the new code without a wrap, so the search moves the
clock between two instants and never slips a whole symbol.

Resets
------

``rst_n`` resets everything. ``CTRL.SOFT_RESET`` resets the datapath (every
unit except ``lor_csr``) through its own synchronizer and leaves the registers
as they are. While the datapath is in reset, the strobe is low, ADC, transmit
and PCS inputs are ignored, ``pcs_rx_valid_o`` is low, soft values, decisions
and erasures are 0, the PGA codes are 32, the phase code is 0, the state is
idle and the transmit mode is silence. Accesses to the coefficient window are
answered with ``PSLVERR`` until the datapath reports reset done
(``STATUS.DP_READY``). Plain registers keep working.

``pready_o`` stays low until the synchronized hardware reset of ``lor_csr`` is
released, so an access that starts in the first cycle after ``rst_n`` rises
waits and then completes normally. The datapath comes out of soft reset two
cycles after ``CTRL.SOFT_RESET`` is cleared. Its first strobe is in its third
cycle out of reset, five cycles after the cycle in which the clearing write
completes, and the word sampled there is word 0. Setting the bit idles the
outputs from the third cycle after the write completes. ``STATUS.DP_READY``
comes from a flag register of the datapath, so it is set from the datapath's
second cycle out of reset, one cycle before its first strobe, and clears in the
cycle in which the datapath enters reset.

Register writes and the datapath
--------------------------------

The datapath uses a copy of the configuration registers that is loaded at
every window edge. A write that completes at the edge ending slot 0 or 1 of
window ``T`` takes effect in window ``T + 1``, and one that completes at the
edge ending slot 2 (the strobe cycle) takes effect in window ``T + 2``.
While ``STATUS.DP_READY`` is low the copy also follows the registers in
every cycle. Status registers show the value held in the window of the read.

Register map
------------

Byte addresses, 32-bit registers, with ``PADDR[1:0]`` ignored. Writes honour
``PSTRB``. Reserved bits read as 0. A write to a read-only register completes
without error and has no effect. An access to an unmapped address completes
with ``PSLVERR`` and has no effect. ``PRDATA`` is 0 except in the access
cycle of a read. ``PSLVERR`` is high only in the last cycle of a transfer
that ends with an error, and low in every other cycle.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4C4F4543
     - Block identifier
   * - 0x0004
     - CTRL
     - RW
     - 0
     - [0] START, [1] SOFT_RESET, [2] ROLE_MASTER, [5:4] REF_PAIR
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [3:0] STATE, [4] EXPORT_READY (state is export), [5] DP_READY,
       [6] DATA_MODE (state is data, quiet or refresh), [7] PHASE_ACQUIRED,
       [8] DIAG_BUSY, [9] LINE_BLOCK, [10] FREQ_LOCKED (slave role, the timing
       loop is released and in its last gear), [11] ALIGN_DONE,
       [12+p] MSE_ALARM of pair p
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - 0
     - [9:0] interrupt bits, listed under Interrupts
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - 0
     - [9:0] enable of the IRQ_STATUS bit in the same position
   * - 0x0014
     - DURATION_AGC
     - RW
     - 8192
     - [19:0] windows, at least 19 after a start-up restart
   * - 0x0018
     - DURATION_ECHO
     - RW
     - 60000
     - [19:0] windows
   * - 0x001C
     - DURATION_FFE
     - RW
     - 100000
     - [19:0] windows
   * - 0x0020
     - DURATION_NEXT
     - RW
     - 60000
     - [19:0] windows
   * - 0x0024
     - DURATION_DFE
     - RW
     - 100000
     - [19:0] windows
   * - 0x0028
     - DURATION_REFRESH
     - RW
     - 256
     - [19:0] windows
   * - 0x0030
     - GROUP_EC_HEAD
     - RW
     - 0x02000907
     - [4:0] MU_ACQ, [12:8] MU_TRACK, [20:16] LEAK, [27:24] START,
       [31] FREEZE
   * - 0x0034
     - GROUP_EC_TAIL
     - RW
     - 0x02000B09
     - as above
   * - 0x0038
     - GROUP_NEXT
     - RW
     - 0x04000B09
     - as above
   * - 0x003C
     - GROUP_FFE
     - RW
     - 0x03000C09
     - as above
   * - 0x0040
     - GROUP_DFE
     - RW
     - 0x03000100
     - as above
   * - 0x0044
     - LOOP_START
     - RW
     - 0x00030303
     - [3:0] GAIN, [11:8] BLW, [19:16] TED (state numbers)
   * - 0x0048
     - LOOP_GAIN
     - RW
     - 0x0A03060A
     - [4:0] GAIN_SHIFT, [12:8] BLW_SHIFT, [20:16] TED_KP, [28:24] TED_KI
   * - 0x004C
     - GAIN_INIT
     - RW
     - 128
     - [15:0] initial digital gain, 2^-8
   * - 0x0050
     - AGC
     - RW
     - 0x01000200
     - [10:0] HIGH, [26:16] LOW
   * - 0x0054
     - IMPULSE
     - RW
     - 0x00000010
     - [7:0] CLIP_HOLD, [29:16] THRESHOLD
   * - 0x0058
     - MSE_CTRL
     - RW
     - 10
     - [3:0] MSE_SHIFT
   * - 0x0060
     - SKEW
     - RW
     - 0
     - [4p+3:4p] depth of physical pair p, 0 to 12 (larger values act as 12)
   * - 0x0064
     - PAIR_MAP
     - RW
     - 0x000000E4
     - [2i+1:2i] physical pair of logical lane i, [8+i] POL_i
   * - 0x0080 + 4p
     - MSE_p
     - RO
     - 0
     - Mean squared error of pair p
   * - 0x0090 + 4p
     - COUNT_p
     - RO
     - 0
     - [15:0] clip events, [31:16] impulse events
   * - 0x00A0
     - PGA
     - RO
     - 0x20202020
     - [8p+5:8p] PGA code of pair p
   * - 0x00A4
     - PHASE
     - RO
     - 0
     - [9:0] phase code, [18:16] LINE_OFFSET (signed), [27:24] GEAR (timing
       loop gear, slave role)
   * - 0x00A8 + 4p
     - GAIN_p
     - RO
     - 128
     - [15:0] digital gain of pair p
   * - 0x00C0
     - TED_CTRL
     - RW
     - 0x0002_4008
     - [7:0] TARGET, [15:8] SLEW (windows per code step in the master role),
       [18:16] DEADBAND (codes)
   * - 0x00C4
     - TED_ACQUIRE
     - RW
     - 4096
     - [15:0] windows inside the deadband before the master-role integrator
       holds, 0 never holds
   * - 0x00C8
     - MSE_THRESH_ECHO
     - RW
     - 0
     - Convergence threshold of the echo phase
   * - 0x00CC
     - MSE_THRESH_FFE
     - RW
     - 50
     - Convergence threshold of the FFE phase
   * - 0x00D0
     - MSE_THRESH_NEXT
     - RW
     - 8
     - Convergence threshold of the NEXT phase
   * - 0x00D4
     - MSE_THRESH_DFE
     - RW
     - 8
     - Convergence threshold of the DFE phase
   * - 0x00D8
     - MSE_THRESH_DATA
     - RW
     - 1024
     - Threshold of the check at the end of the DFE phase
   * - 0x00DC
     - ALARM_CTRL
     - RW
     - 0
     - [15:0] HOLDOFF (windows), [19:16] RETRAIN_STATE, [31] ENABLE
   * - 0x00E0
     - ALARM_THRESH
     - RW
     - 0
     - MSE alarm threshold
   * - 0x00E4
     - DIAG_CTRL
     - RW
     - 0
     - [0] START (reads 0), [5:4] PAIR, [15:8] FIRST_TAP,
       [31:16] TAP_LENGTH (distance units per tap)
   * - 0x00E8
     - RESTARTS
     - RO
     - 0
     - [15:0] start-up restarts, [31:16] retrains, both saturating
   * - 0x00EC
     - TED_HOLD
     - RW
     - 0x2000_000F
     - [4:0] LEVEL (the timing loop waits until the reference pair's MSE is
       under 2^LEVEL, 0 never waits), [31:16] STEP (windows without progress
       before a half-symbol phase step, 0 never steps)
   * - 0x00F0 + 4p
     - SNR_p
     - RO
     - 0xFFFF
     - [15:0] SNR of pair p
   * - 0x0100
     - DIAG_TAP
     - RO
     - 0
     - [7:0] echo tap of the largest reflection
   * - 0x0104
     - DIAG_AMPLITUDE
     - RO
     - 0
     - [17:0] signed amplitude on the head-tap LSB scale, sign-extended to
       32 bits
   * - 0x0108
     - DIAG_DISTANCE
     - RO
     - 0
     - [23:0] distance of the reflection in TAP_LENGTH units
   * - 0x010C
     - ALIGN
     - RO
     - 0
     - [2p+1:2p] symbol alignment of physical pair p, signed (-1, 0 or +1)
   * - 0x0110
     - ALIGN_CTRL
     - RW
     - 0x1014A681
     - [0] ENABLE, [7:4] DWELL (the check must ask for a move in 2^DWELL
       consecutive windows), [11:8] MINUS and [20:16] PLUS (first-precursor
       levels in sixteenths of the main tap, 0 turns that direction off,
       MINUS also applies to the precursor less the first postcursor),
       [15:12] LEVEL (the pair's MSE must be under 2^LEVEL, 0 drops the
       condition), [31:24] SETTLE (slave-role settle time, units of 256
       windows)
   * - 0x0114
     - TED_GEAR
     - RW
     - 0x2000_0602
     - [4:0] KP_ACQ and [12:8] KI_ACQ (slave-role timing loop gains of gear
       0), [31:16] STEP (running windows per gear, 0 runs at ``TED_KP`` and
       ``TED_KI`` at once)
   * - 0x0118
     - TED_FREQ
     - RW
     - 0x2000
     - [15:0] START (the slave-role loop acquires the frequency from START
       windows into the echo state until the state ends or the loop is
       released, 0 turns the acquisition off)
   * - 0x8000 to 0xFFFC
     - coefficient window
     - RW
     - 0
     - Adaptive tap registers, listed under Coefficient window

The timing, threshold, alarm and diagnostics fields are used as the
specification states in its Timing loop, Sequencer and Monitor sections,
which also give the units of the MSE thresholds and the format of ``SNR_p``.
The alignment fields and ``STATUS.ALIGN_DONE`` are defined in its Symbol
alignment section.

The PCS sees every lane at a fixed latency. An alignment of +1 decides each
symbol one index later and takes one symbol off the pair's FIFO depth
(``SKEW`` plus one minus the alignment), so a partner symbol reaches the PCS
in the same window whatever alignment the pair takes, and the first precoded
symbol still falls in window ``T_a + 32``. Alignment moves, and the returns
of pairs whose move by -1 fails, happen only in training and can each repeat
or skip one training symbol on its lane. A return is seen as a move of its
pair by +1 that brings back the taps of the old alignment. For a move or
return decided in window ``T``, ``ALIGN`` changes from window ``T + 3``, the
pair's FFE and DFE window writes whose slots fall in ``T + 1`` or ``T + 2``
are carried, and a read in ``T + 2`` returns the register before the change.
``ALIGN`` is final while ``STATUS.ALIGN_DONE`` reads 1, because a window in
which a return is decided does not set ``ALIGN_DONE``. The DFE state ends
only when no move or return is in flight, so ``ALIGN`` does not change from
the first export window on, and every DFE read served from that window on
returns the tap's final value. ``ALIGN_DONE`` reads 1 from the first export
window at the latest, or from the window after it when a returned pair is
still waiting for its retry at the end of the DFE state.

A write of 1 to ``DIAG_CTRL.START`` starts a search. The datapath sees start
high for exactly one window, the window in which that write takes effect
under the rule above, together with the ``PAIR``, ``FIRST_TAP`` and
``TAP_LENGTH`` written with it. Two starts that would take effect in the same
window give one start, and a start written while ``STATUS.DP_READY`` is low is
dropped.

``STATUS.LINE_BLOCK``, ``PHASE.LINE_OFFSET`` and the line offset in
``DIAG_DISTANCE`` follow the specification's Range of the line offset and
Cable diagnostics subsections, and ``PHASE.GEAR``, ``STATUS.FREQ_LOCKED``,
``TED_GEAR`` and ``TED_FREQ`` its Slave role subsection of the Timing loop. Every status field
shows the value held in the window of the read.

Interrupts
----------

Every source is a one-cycle event pulse from the datapath. An event sets its
``IRQ_STATUS`` bit at the end of the cycle in which it pulses, whether the bit
is enabled or not, and the bit stays set until software writes 1 to it.
``irq_o`` is high while any set bit is enabled, one cycle later than the
registers. The window of each pulse is given in the specification's
Interrupt events table (Sequencer section).

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - EXPORT_READY
     - The sequencer enters export
   * - 1
     - DATA_MODE
     - The switch from export to data
   * - 2
     - CLIP
     - A clipped word on any pair
   * - 3
     - STATE
     - Any change of ``STATUS.STATE``
   * - 4
     - MSE_ALARM
     - The MSE alarm of a pair fires and starts a retrain
   * - 5
     - RETRAIN
     - A retrain starts
   * - 6
     - RESTART
     - The start-up restarts from AGC
   * - 7
     - IMPULSE
     - An impulse event on any pair
   * - 8
     - DIAG_DONE
     - A diagnostics search finishes
   * - 9
     - LINE_BLOCK
     - A run of timing-loop crossings blocked at the end of the line range
       begins

Coefficient window
------------------

The window gives software the full register of every adaptive tap, guard
bits included. A read returns the register sign-extended to 32 bits. A write
takes the low bits of ``PWDATA`` up to the register width and ignores the
rest, so writing back a value that was read restores the tap exactly. A tap
has no byte lanes, so a window write must have every ``PSTRB`` bit set.

.. list-table::
   :header-rows: 1

   * - Block
     - Byte address
     - Taps
     - Register bits
   * - Echo of physical pair ``p``
     - 0x8000 + 0x400 p + 4 j
     - ``j`` from 0 to ``EcTaps - 1`` (223, reduced size 31)
     - 26 for the head (``j < EcHeadTaps``), 20 for the tail
   * - NEXT canceller ``c = 3 p + i``
     - 0x9000 + 0x100 c + 4 j
     - ``j`` from 0 to ``NextTaps - 1`` (47, reduced size 11)
     - 22
   * - FFE of physical pair ``p``
     - 0xA000 + 0x40 p + 4 k
     - ``k`` from 0 to 15
     - 22
   * - DFE of logical lane ``i``
     - 0xA100 + 0x80 i + 4 (k - 1)
     - ``k`` from 1 to 24
     - 22

The NEXT canceller numbering is the one of the specification's Cancellers
section. The DFE block is addressed by logical lane, so it follows
``PAIR_MAP``. For example, FFE tap 3 of physical pair 2 is at 0xA08C, and the
first DFE tap of logical lane 1 is at 0xA180.

An echo or NEXT tap index names the canceller's own register, and a
realignment in the master role never moves a coefficient. Tap ``j``
multiplies the transmit word ``2 + LINE_OFFSET + j`` symbols older than the
ADC word it cancels, with ``LINE_OFFSET`` the field of ``PHASE``. So a
reflection keeps its tap across a line move, and software that converts a tap
to a delay adds ``2 + LINE_OFFSET``. For example, tap 40 read at a line offset
of -1 covers the echo 41 symbols behind our transmit word.

``lor_csr`` passes a window access to ``lor_lms`` from its first access
cycle and holds ``PREADY`` low until ``lor_lms`` answers. The access phase of
a read lasts at most 17 cycles and that of a write at most 18. A write waits
one round, and then lasts at most 30 cycles, when its slot falls next to an
event that concerns its tap: a realignment in the master role for an echo or
NEXT tap, or an alignment move or return of the tap's own pair for an FFE or
DFE tap. No write waits twice. The specification's Coefficient window section
derives these bounds and says which value a read returns and where a write
lands.
Plain registers keep zero wait states. An access completes with ``PSLVERR`` and without effect, and a
read returns 0, in these cases:

* the address is in the window but outside every block (for example echo
  tap 224 of pair 0 at 0x8380, DFE tap 25 of lane 0 at 0xA160, and every
  address from 0xA300 up), answered with no wait,
* ``STATUS.DP_READY`` is low in the setup cycle, answered with no wait,
* a write has ``PSTRB`` other than 0xF, answered with no wait,
* a write to the fixed FFE main tap of any pair or to the pinned precursor of
  the reference pair (``CTRL.REF_PAIR``), which are never adapted, answered
  in the third access cycle,
* ``STATUS.DP_READY`` falls before ``lor_lms`` answers, in which case the
  transfer completes in the first cycle with ``DP_READY`` low.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A register write and a datapath event in the same window
     - The event uses the old value. The write takes effect from the window
       given above
   * - An event and a W1C clear of the same ``IRQ_STATUS`` bit in one cycle
     - The bit stays set, so no event is lost
   * - A write to ``IRQ_ENABLE`` and an event of that bit in one cycle
     - The order is free. The status bit is set either way and ``irq_o``
       rises two cycles later
   * - A write to an ``MSE_THRESH``, ``ALARM_THRESH`` or ``ALARM_CTRL``
       field while a phase or the alarm is running
     - The sequencer compares against the value held in each window, so the
       new value counts from the window in which the write takes effect. A
       threshold raised above the MSE can end a phase at its next check
   * - ``DIAG_CTRL.START`` written while ``STATUS.DIAG_BUSY`` is set
     - The start is ignored and the search in progress runs on
   * - ``CTRL.SOFT_RESET`` written while the datapath is in reset
     - It stays in reset for as long as the bit is set
   * - A coefficient window access while ``STATUS.DP_READY`` is low
     - ``PSLVERR``, no effect
   * - A coefficient window access and a soft reset. One transfer at a time
       means the write that sets ``CTRL.SOFT_RESET`` ends first, and
       ``DP_READY`` falls in the second cycle after it, in the access phase of a
       window access that starts right behind it
     - The access completes with ``PSLVERR`` in the first cycle with
       ``DP_READY`` low. A read returns 0, and a write is lost with every
       other coefficient when the datapath reset clears them
   * - A coefficient window access and an LMS update of the same tap
     - A read returns one whole register and a write is never lost under an
       update, as the specification's Coefficient window section states
