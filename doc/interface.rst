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
       later. A larger code samples later, and the AFE takes a wrap of the
       code the short way round
   * - ``afe_role_master_o``
     - out
     - 1
     - Role, from ``CTRL.ROLE_MASTER``
   * - ``pcs_tx_i``
     - in
     - 4 x 10
     - Transmit reference words, sampled with the strobe
   * - ``pcs_rx_soft_o``
     - out
     - 4 x 14
     - Soft symbol per logical lane, soft units, held for a window
   * - ``pcs_rx_dec_o``
     - out
     - 4 x 5
     - Decision per logical lane in level units (odd -15 to 15 in data mode,
       +8 or -8 in training, 0 in residual mode)
   * - ``pcs_rx_erasure_o``
     - out
     - 4
     - Erasure flag per logical lane, set on the placeholder of a symbol lost
       in a backward wrap. Wraps are not built yet, so it is always 0
   * - ``pcs_rx_valid_o``
     - out
     - 1
     - High in slot 0 of every window that carries a new output symbol
   * - ``pcs_seq_state_o``
     - out
     - 4
     - Sequencer state (idle 0 to refresh 9)
   * - ``pcs_tx_mode_o``
     - out
     - 2
     - Transmit mode the PCS must use: 0 silence (idle), 1 PAM-2 training
       (AGC to export), 2 data
   * - ``pcs_lpi_i``
     - in
     - 1
     - Low-power request, sampled with the strobe
   * - ``pcs_data_start_i``
     - in
     - 1
     - Data-mode announcement, sampled with the strobe, acted on in export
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
     - Low while ``lor_csr`` is in reset, otherwise high (zero wait states)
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
outputs from the third cycle after the write completes.

Register writes and the datapath
--------------------------------

The datapath uses a copy of the configuration registers that is loaded at
every window edge. A write that completes at the edge ending slot 0 or 1 of
window ``T`` takes effect in window ``T + 1``, and one that completes at the
edge ending slot 2 (the strobe cycle) takes effect in window ``T + 2``. Status
registers show the value held in the window of the read.

Register map
------------

Byte addresses, 32-bit registers, with ``PADDR[1:0]`` ignored. Writes honour
``PSTRB``. Reserved bits read as 0. A write to a read-only register completes
without error and has no effect. An access to an unmapped address completes
with ``PSLVERR`` and has no effect. ``PRDATA`` is 0 except in the access
cycle of a read. ``PSLVERR`` changes only in setup and access cycles and keeps
its value while ``PSEL`` is low.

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
       [6] DATA_MODE (state is data, quiet or refresh)
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] EXPORT_READY (export entered), [1] DATA_MODE (export to data
       switch), [2] CLIP (any pair clipped)
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x0014
     - DURATION_AGC
     - RW
     - 8192
     - [19:0] windows
   * - 0x0018
     - DURATION_ECHO
     - RW
     - 120000
     - [19:0] windows
   * - 0x001C
     - DURATION_FFE
     - RW
     - 80000
     - [19:0] windows
   * - 0x0020
     - DURATION_NEXT
     - RW
     - 60000
     - [19:0] windows
   * - 0x0024
     - DURATION_DFE
     - RW
     - 60000
     - [19:0] windows
   * - 0x0028
     - DURATION_REFRESH
     - RW
     - 256
     - [19:0] windows
   * - 0x0030
     - GROUP_EC_HEAD
     - RW
     - 0x02000D0A
     - [4:0] MU_ACQ, [12:8] MU_TRACK, [20:16] LEAK, [27:24] START,
       [31] FREEZE
   * - 0x0034
     - GROUP_EC_TAIL
     - RW
     - 0x0200110E
     - as above
   * - 0x0038
     - GROUP_NEXT
     - RW
     - 0x04000F0C
     - as above
   * - 0x003C
     - GROUP_FFE
     - RW
     - 0x03000A07
     - as above
   * - 0x0040
     - GROUP_DFE
     - RW
     - 0x05000200
     - as above
   * - 0x0044
     - LOOP_START
     - RW
     - 0x00030303
     - [3:0] GAIN, [11:8] BLW, [19:16] TED (state numbers)
   * - 0x0048
     - LOOP_GAIN
     - RW
     - 0x0E0C0610
     - [4:0] GAIN_SHIFT, [12:8] BLW_SHIFT, [20:16] TED_KP, [28:24] TED_KI
   * - 0x004C
     - GAIN_INIT
     - RW
     - 128
     - [15:0] initial digital gain, 2^-8
   * - 0x0050
     - AGC
     - RW
     - 0x01800300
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
     - [9:0] phase code
   * - 0x00A8 + 4p
     - GAIN_p
     - RO
     - 128
     - [15:0] digital gain of pair p
   * - 0x8000 to 0xFFFC
     - coefficient window
     - RW
     - 0
     - Not built yet. Every access completes with ``PSLVERR``

Requests that meet
------------------

* A register write and a datapath event in the same window: the write takes
  effect from the window given above. The event uses the old value.
* ``IRQ_STATUS`` set and W1C clear of the same bit in one cycle: the bit stays
  set, so no event is lost.
* ``CTRL.SOFT_RESET`` written while the datapath is in reset: it stays in reset
  for as long as the bit is set.
* Coefficient window access while ``STATUS.DP_READY`` is low: ``PSLVERR``, no
  effect.
