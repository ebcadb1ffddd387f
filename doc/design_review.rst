Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added three cases
(R2-1 to R2-3). The table keeps each case, its severity, the fix and what
covers it today. "Not written yet" means that no test covers the case in this
repository yet.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Master role at 100 m in data mode. A 1/128 UI code step moves the ADC
       against our transmit grid, and the echo residue it leaves is only
       about 7 dB under the far-end signal. A loop that dithers by one code
       loses the link.
     - High
     - The phase code has 10 bits, so a step costs about -25 dB against the
       far end. The master role adds a slew limit and a deadband, holds the
       integrator after acquisition, and the cancellers keep adapting.
     - Timing unit tests (slew, deadband, acquisition, integrator hold),
       top-level ``test_master[steady_code]`` (reduced, no code step after
       acquisition), model tests. The 100 m master-role run
       (``master_100m.py``) did not hold the link (README known issues)
   * - DR-2
     - Slave role in data mode with the partner at +100 ppm. The detector
       and the gain loop correlate against modulo-reduced decisions, which
       are not the channel symbols, and the detector gain falls by about
       16 dB at 100 m.
     - High
     - In data mode the slicer rebuilds the channel-input symbols from the
       frozen DFE taps and the unreduced decisions, and the timing and gain
       loops use those.
     - Slicer unit bench (rebuild against a precoder model). The jitter
       target on the model is not measured, because no 100 m start-up holds
       data mode yet (README known issues)
   * - DR-3
     - A 12-bit tail tap within 25 LSB of its optimum gets an update that
       rounds to zero at the coefficient LSB, so the taps stall and the tail
       residue stays about 19 dB over its floor. The leak also rounds with a
       bias.
     - High
     - Every adapted register holds 8 guard bits below its stated width,
       the lanes read the stated bits, and the leak rounds toward zero and
       stops while its group is frozen.
     - LMS unit bench (update and leak rounding, gain normalization). The
       SNR target on the model runs but is missed (README known issues)
   * - DR-4
     - Pair D leads pair A by 12 symbols. A single switch instant slices 12
       PAM-16 symbols of one pair as PAM-2, and an erasure marked at one
       strobe lands on a good symbol of one pair.
     - High
     - Each pair switches to data mode at its own window from a PCS
       announcement made 32 windows ahead, the deskew FIFOs are read
       together, and the erasure bit travels with its symbol.
     - Slicer unit bench (per-pair switch with skew); top-level random runs
       with skew and pair map; model test of maximum skew with a swapped pair
       map through a realignment, front-end bench with depths 0 to 14 through
       line moves and alignment changes. The top-level ``skewed_swap`` case
       crosses with depths 0, 0, 12 and 0 and swapped pairs, and the
       placeholder of the depth-12 pair leaves 12 reads after the others
   * - DR-5
     - With the FFE main tap fixed and a gain loop, gain times the FFE still
       spans every response, so phase and taps drift together until taps
       saturate.
     - Medium
     - The first precursor tap is pinned to zero on the timing reference
       pair as well.
     - ``dv/targets/long_run.py``: bit-exact model at 30 m, 200,001 data
       windows, the phase, the integrator, the gains and every FFE tap stay
       under half of their limits (largest FFE register 287,902 of 2,097,152)
   * - DR-6
     - Echo trained only in residual mode has the far-end power as its error
       floor, so the step has to be so small that start-up takes about
       900,000 symbols.
     - High
     - Every group keeps adapting decision-directed after its start. The
       specification budgets each phase, 328,256 symbols in all.
     - Start-up target on the model (``startup_100m.py``): data state at
       window 328,195 with the decisions following the partner at the
       register reset values. The 1 m closed-loop link check
       (``dv/targets/test_link.py``) holds data mode
   * - DR-7
     - A full-size closed-loop start-up in Verilator takes minutes and about
       twenty mutants each need a full top-level rebuild, so CI overruns.
     - Medium
     - Reduced-size top-level CI with one full-size run, short programmed
       durations, unit benches for lor_ec, lor_lms and lor_slicer, and
       ccache for mutant rebuilds.
     - CI wall time per step in the README
   * - DR-8
     - A forward wrap and then a backward wrap. A zero inserted ahead of the
       slicer lengthens the path by one symbol for good, so every canceller
       tap takes its neighbour's gradient and diverges.
     - High
     - The path length never changes. A backward wrap advances the FFE line
       by two places with a zero, and the erasure placeholder joins after
       the slicer. Changed by case M-1: the gap is closed behind the main
       tap only.
     - FFE and output-side unit benches, model tests of the path length,
       top-level ``path_length`` (held reference word) and the slow
       ``path_length_link`` (round trip on a working 1 m master link), in
       which index n leaves in window n + 12 + d_p - a_p again after the
       round trip
   * - DR-9
     - The phase jitters around a symbol boundary. A shift down drops tap 0,
       the shift back zero-fills it, a tap that crosses into the tail loses
       its low bits, and two crossings within the AFE latency need two
       pending shifts.
     - High
     - Crossing hysteresis, and the code is held for the AFE latency after a
       crossing. The guard copies of the first design are gone: a
       realignment now moves the four transmit delay lines instead of the
       coefficients, so no tap is dropped or converted and a crossing
       straight back restores the old alignment exactly (R4-1, R4-2).
     - Canceller unit tests ``line_moves``, ``line_round_trip`` and
       ``line_stream`` (every estimate against the convolution with the
       moved line, round trips exact, 169 random moves), timing unit tests of
       the hold and hysteresis, model test, top-level ``two_backward`` (two
       backward crossings and one straight back, every estimate checked
       against an independent convolution of the read-back taps),
       ``cross_both_ways`` and model test
       ``test_straight_back_returns_every_estimate``
   * - DR-10
     - A clip freeze holds qualify low while software writes echo tap 40.
       The update is skipped, so the write is lost and APB still answers
       OKAY. The same happens in quiet, for frozen groups and fixed taps.
     - High
     - An APB write owns its slot's write-back whatever qualify, freeze or
       group state say, and a canceller write whose slot lies in the two
       windows before a realignment's line move waits one round.
     - LMS unit bench (``window_collisions``, ``window_frozen_groups``,
       ``window_unqualified``), the write-ownership assertions of the LMS
       checker, the readback proof and the top-level
       ``test_coefficient_window``, and the LMS unit test ``window_realign``
       for a write that straddles a realignment
   * - DR-11
     - Data mode and then quiet. The far end is silent, the error is at its
       largest, the MSE alarm fires a retrain, and the timing and gain loops
       walk on noise.
     - High
     - In quiet qualify is low and the leak, both timing paths, the
       front-end loops and the monitor hold. A settle window follows
       refresh.
     - Top-level ``test_quiet_after_drift`` (bit-exact, with the echo
       drifting during quiet). The slow ``quiet_after_drift_link`` case, which
       also checks the re-convergence, has not been run yet. The alarm settle
       rule has an assertion in the sequencer checker
   * - DR-12
     - rst_n rises and an APB write in the next two cycles completes while
       lor_csr is still in synchronized reset. After a soft reset a
       coefficient access reaches the LMS engine in reset and PREADY never
       returns.
     - Medium
     - PREADY stays low until lor_csr's synchronized reset is released, and
       coefficient access and PSLVERR follow the datapath's reset-done
       signal.
     - Top-level reset tests (access in the first cycle after each reset)
   * - R2-1
     - Pair B arrives 2.5 symbols after pair A. The deskew removes whole
       symbols only, the shared phase leaves A and B about a quarter symbol
       off, and with every first precursor pinned the precursor ISI stays.
       In data mode it is about 1.4 rms against a decision distance of 1.
     - High
     - Timing comes from one reference pair (``CTRL.REF_PAIR``) and only that
       pair's first precursor is pinned, so the other FFEs absorb the
       fractional skew.
     - Top-level ``test_pair_skew_startup`` (bit-exact) and
       ``bound.py --half``. The slow ``pair_skew_link`` case has not been run
       yet. The FFE main tap moved
       to tap 4, so the other pairs have four precursor taps. A pair can still
       lock to the neighbouring symbol alignment (README known issues)
   * - R2-2
     - Pair A is programmed for 12 symbols of skew. A backward wrap leaves
       its FIFO one entry over, nothing drains it, and a second backward wrap
       overflows the spare entry and misaligns every later output.
     - High
     - After a backward wrap the surplus symbol leaves with a second valid
       pulse in a spare cycle, so every FIFO returns to its programmed depth.
       Stated in the specification.
     - Output-side unit bench (second reads, placeholders), the
       ``deskew_realign`` proof (k-induction at the full size, depths 0 to
       14), model test of two backward realignments, top-level
       ``two_backward`` and ``cross_both_ways``
   * - R2-3
     - A fault 10 m down the cable returns near tap 20, in the head bank,
       but the diagnostics search only the tail bank and report a smaller
       tail reflection with the wrong distance.
     - Medium
     - The search covers both banks from a programmable first tap, with head
       and tail values on one scale. Stated in the specification.
     - Top-level ``test_diag_reflections`` with reflections in the head and
       the tail bank (reduced size), and the slow
       ``test_diag_reflections_full`` at about 10 m and 60 m, which has not
       been run yet

Cases found while building the link and register work
------------------------------------------------------

The cases below were found by the target runs, the tests and synthesis while
the changes were made. The changes themselves (main tap 4, first-precursor
timing criterion, step normalization, restart clear through the update ports,
the coefficient window) were later read by the reviewer of the master role
(below), who found case R3-2 in them and no other fault.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - With the FFE main tap at tap 2, a pair sampled half a symbol late has
       one free precursor tap and reaches about 27 dB at 1 m.
     - High
     - Main tap at tap 4, the tap before it pinned on the reference pair.
     - ``bound.py --mains``, specification Link budget
   * - L-2
     - With the DFE running, Mueller-Muller settles where the first pre- and
       postcursor are equal, 4 dB from the best phase at 30 m and with no
       crossing at all at 100 m.
     - High
     - The detector correlates the previous error with the sign of the
       current symbol and settles where the first precursor is
       ``TARGET / 2048`` of the cursor.
     - ``bound.py``, timing unit tests, top-level bit-exact runs
   * - L-3
     - The canceller step scales with the digital gain (about 0.16 at 1 m,
       above 1 at 100 m), so at 1 m data mode is lost with the same registers.
     - High
     - Canceller shifts are offset by the leading-one position of the
       pair's gain.
     - LMS unit bench ``gain_normalization``, ``test_link.py``
   * - L-4
     - ``CTRL.REF_PAIR`` changes while the loop runs. The detector keeps the
       previous error of the old pair and mixes two pairs in one term.
     - Medium
     - The previous error of every pair is kept.
     - Timing unit tests
   * - L-5
     - The synchronized datapath reset is used as data in ``lor_csr``. Before
       placement that net has 78,218 loads, so every configuration flop
       fails setup by up to 11 ns.
     - Medium
     - A reset-done flag register gives ``DP_READY``, so the reset net drives
       reset pins only.
     - Top-level reset and register tests. Synthesis not re-run

Cases found while specifying the master role
--------------------------------------------

These cases were found by working the master-role rules through window by
window while the specification's Master role section was written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M-1
     - A backward realignment closes the gap by advancing the whole FFE line
       two places with a zero at position 1. The word at position
       ``M - 1`` then jumps past the main tap, so index ``S`` decides word
       ``S - 3`` and the symbol of word ``S - 4`` is lost without a
       placeholder, which shifts the PCS stream by one symbol.
     - High
     - The line keeps one word per window ahead of the main tap and closes
       the gap behind it, so the main tap never skips a word and only the
       skipped partner symbol gets a placeholder.
     - FFE unit bench (gap close against its own model), model tests of the
       FFE gap, top-level ``cross_both_ways``, ``two_backward`` and
       ``path_length``
   * - M-2
     - An LMS update read in window ``S - 2`` writes in slot 2 of window
       ``S - 1``, at the same edge as the canceller shift, so the written
       value and the shifted value collide.
     - High
     - Qualify is low from ``S - 2``, and coefficient window writes served
       in ``S - 2`` and ``S - 1`` wait one round. Since the line move no
       coefficient moves at that edge, and the skip and the carry were
       kept.
     - LMS unit test ``window_realign``, checker assertion that no write-back
       lands in ``S - 1`` or ``S``
   * - M-3
     - A forward realignment is followed, after a start-up restart, by a
       backward one. The end guard still holds the tap dropped before the
       restart and would bring it back into the cleared canceller.
     - Medium
     - First a restore flag from ``lor_ted``. Since the lines move instead
       of the coefficients there is no end guard, and a restart walks the
       line offset back to 0 one place per window.
     - Canceller unit test ``line_moves`` (walk back from +2 and -2), model
       test ``test_walk_back_after_a_failed_export_check``
   * - M-4
     - A restart clears the phase while its whole-symbol part is nonzero,
       which looks like a crossing and would shift the cleared cancellers.
     - Low
     - The clear of a restart is not a crossing.
     - Timing unit tests (restart with a nonzero whole-symbol part)

Review of the master role
-------------------------

The Master role section was then given to a reviewer who had no part in it,
with only the requirements, the specification and the interface document.
The reviewer also read the earlier link changes. The cases below are the
faults that the reviewer showed, with the fix that was made.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A backward realignment between the data announcement and the switch
       shifts every later index by one partner symbol, so the first precoded
       symbol is sliced in training mode.
     - High
     - No crossing in the export state or in windows ``T_a + 1`` to
       ``T_a + 64``, and in the master role the PCS must not announce in
       the first 32 windows of export.
     - Timing unit tests of the crossing block, model tests
   * - R3-2
     - Two pairs of the 30 m channel of seed 3 reach only 24 dB when they
       lock on the symbol with the largest sample, and nothing picks the
       better alignment.
     - High
     - Each pair other than the reference pair moves to the other alignment
       in training when its first precursor asks for it and, for a move by
       -1, lies the ``MINUS`` level below tap ``M + 1`` as well, so a long
       cable's sharpening taps do not move a pair (specification, Symbol
       alignment). The check is on at reset. At half skew the pairs hold
       data mode at 1, 30 and 100 m on seeds 1 to 3, but miss the 1 dB
       criterion at 1 and 30 m (README known issues).
     - ``snr.py --half-skew --against-bound`` at 1, 30 and 100 m, seeds 1
       to 3 (``dv/targets/README.rst``, Symbol alignment with half-symbol
       skew), model test ``test_model_half_skew.py`` and slow top-level
       ``pair_skew_link``. The 30 m channel of
       seed 3 needs no move and holds data mode, with 11.6 % symbol errors
       on pair 2 at the default spread with or without the check
   * - R3-3
     - With the hold counter cleared by a restart, a crossing can land
       inside the restart clear round and leave taps uncleared.
     - Medium
     - A restart loads the hold counter with 18.
     - Timing unit tests, model tests
   * - R3-4
     - Two realignments 19 windows apart. A qualify block kept for the
       newest one only raises qualify while the first one's errors are
       still wrong.
     - Medium
     - The block is a counter reloaded at each realignment, so two blocks
       give their union.
     - Slicer unit test ``realign_block``, model tests
   * - R3-5
     - The kept head/tail difference goes stale when the first tail tap
       adapts or is written between a forward and a restoring backward
       shift, and brings back a wrong head tap.
     - Medium
     - First the guard was made the old head tap, used only while the first
       tail tap still held the value converted into it. Since the lines move
       instead of the coefficients, no tap is converted and no guard exists.
     - Canceller unit test ``line_round_trip``, model test
       ``test_straight_back_returns_every_estimate``
   * - R3-6
     - A coefficient write carried past a realignment takes 30 cycles, more
       than the 18 the interface promised.
     - Medium
     - The interface states 30 cycles and lists the case.
     - LMS unit test ``window_realign``, readback checker
   * - R3-7
     - A burst read of all echo taps, or a diagnostics scan, that straddles
       a canceller shift returns one tap twice and loses another.
     - Medium
     - No crossing while a search is busy or a canceller group is frozen.
     - Timing unit tests of the crossing block
   * - R3-8
     - The realignment spans were written for a main tap of 4, so another
       main tap leaves contaminated errors qualified.
     - Medium
     - The spans are written in terms of ``M`` and derived from
       ``FfeMainTap``.
     - Model tests with the main tap at 6
   * - R3-9
     - The start-up budget table gave durations that were not the register
       reset values.
     - Medium
     - One set of values in the specification.
     - Document change
   * - R3-10
     - The MSE average and the impulse counters take the errors that a
       realignment makes wrong, which can fail the export check.
     - Medium
     - Both skip the errors of the realignment block.
     - Monitor unit tests, model tests
   * - R3-11
     - The text left the round-phase counter's value in window 0 open.
     - Low
     - Stated as 0.
     - Document change

Cases found in the closed-loop runs
-----------------------------------

These cases came out of the 100 m runs and the master-role link runs on the
models, after the master role was built. Each changed a rule of the
specification, and the models, the RTL and the unit tests changed with it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - On the 100 m channel the reference pair's exported feedback filter
       is not minimum phase (first tap 1.27 times the cursor, a root at
       1.024). The rebuilt symbol that fed the timing detector in data mode
       runs away after one decision error, the detector sees only its target
       term and the loop walks off the frozen precoder, so data mode was
       lost within 12,000 windows in both models.
     - High
     - In data mode the detector uses the slicer's unreduced decision,
       ``rs(3 v e, 2)``, which has the same mean as the training form.
     - Model test ``test_timing_loop_data_mode``, timing unit test
       ``detector_forms``, ``snr.py`` at 100 m (data mode held in both models)
   * - L-2
     - A crossing in data mode restored the end and boundary guards of a
       crossing made the other way during training, thousands of windows
       earlier. The stale head tap raised the echo residual from about 3 to
       10 LSB rms and the link was lost after the crossing.
     - High
     - First a restore timer. Since then a realignment moves the transmit
       delay lines, no guard exists and nothing stale can come back, so the
       timer is gone as well.
     - Model test ``test_straight_back_returns_every_estimate``, canceller
       unit test ``line_round_trip``, ``master_100m.py --length 30
       --approach 64`` (one forward crossing in data mode, dip 0.45 to
       0.59 dB, recovered in 256 windows)
   * - L-3
     - A restart decided before the previous restart's clear round had ended
       replaced that round in the model and in the LMS checker, while the
       engine made both, as specified.
     - Medium
     - The model and the checker keep one clear round per restart. Since
       the AGC state after a restart lasts at least 19 windows (R5-7), the
       next restart comes at ``W + 20`` at the earliest and the clear round
       ends by ``W + 10``, so the case can no longer arise in the design.
     - Model test ``test_a_restart_inside_a_clear_round_keeps_that_round``
       (with a forced block). Top-level ``back_to_back_restarts`` checks
       restart windows and clear rounds in every round phase under the
       19-window AGC state

Review of the line move, the slave frequency and the symbol alignment
---------------------------------------------------------------------

The third change of the plan moves the transmit delay lines at a
realignment, keeps the slave's phase turning at its acquired frequency through
every hold, narrows the loop in gears, and lets each pair other than the
reference pair pick its symbol alignment. A reviewer of the changed plan found
R4-1 to R4-5 before the work began. A second reviewer, with only the
requirements, the specification and the interface document, worked the
written rules through window by window afterwards and found R5-1 to R5-10.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - With the lines moved a coefficient keeps its physical echo delay, so
       the span that the taps cover moves with the offset. After two
       forward crossings an echo onset one symbol after nominal tap 0 is
       no longer cancelled.
     - High
     - The lines read with a look-ahead of two words. The interface asks
       for an AFE latency of 4 to 5 symbols, which puts the onset at tap 2
       or later at nominal, and the channel uses 5.
     - Convolution checker through every line move (canceller unit bench),
       ``test_channel.py`` span check at offsets -2 and +2. At 100 m the far
       end's echo tail reaches past the last tap, 31 to 35 dB under the far-end
       signal against the 41.1 dB limit, expected to fail (README known
       issues)
   * - R4-2
     - Master role with a reference pair that cannot train. The half-symbol
       search walks the phase forward until the line offset reaches its
       limit, and a restart keeps the offset, so every later start-up begins
       at the wall.
     - High
     - The search step flips bit 23 of the phase and never changes its
       whole-symbol part, a restart walks the line back to 0, and a
       crossing out of -2 to +2 is blocked with the integrator held, a
       status bit and an interrupt, and restarts the start-up before data.
     - Model tests ``test_block_before_data_restarts``,
       ``test_block_in_data_only_holds``, ``test_hold_step_keeps_the_whole_symbols``,
       timing unit tests ``line_range_blocks_at_both_ends`` and
       ``hold_step_flips_the_half_symbol_master``, top-level
       ``test_master[hold_search]``, ``blocked_edge`` (a block at -2 in data
       holds with ``STATUS.LINE_BLOCK`` and its interrupt, and a later restart
       walks the offset back to 0) and ``blocked_startup`` (a block at +2
       before data restarts the start-up)
   * - R4-3
     - A slave at +100 ppm enters quiet, or retrains from the echo state
       where the loop is off. The phase freezes and the clock slips up to six
       symbols before the loop runs again.
     - High
     - In the slave role the phase turns by the integrator in every window
       of every state, and a hold stops only the detector's updates.
     - Model tests ``test_flywheel_turns_the_phase_in_quiet_and_refresh`` and
       ``test_flywheel_turns_through_an_echo_state_retrain``, timing unit test
       ``slave_flywheel_in_every_state``, and on the bit-exact model at 100 m
       and +100 ppm a 50,000-window quiet (the phase moved -0.0015 UI, link
       held) and a retrain from the echo state with the register durations
       (link regained), both in ``jitter.py --events``. With a 2 % echo
       drift over the quiet the link is lost, which the flywheel does not
       cause (README, known issues)
   * - R4-4
     - A pair at a programmed depth of 0 whose better alignment is one
       symbol older needs a depth of -1, and one at 12 needs 13.
     - Medium
     - Every pair's depth is ``SKEW + 1 - a_p``, 0 to 14, with 16 entries
       per FIFO.
     - Slow top-level ``test_align_depths`` (reduced 1 m link, pairs at
       ``SKEW`` 0 and 12 move by -1 in the FFE state, lanes checked against
       the channel's own deskew at the end, which reaches 13 / 0 / 12 / 13),
       bit-exact with ``ALIGN`` read around each move. ``test_align_short``
       in ``make test`` makes the same moves in a short start-up but its
       pair at ``SKEW`` 0 does not retrain after the move (expected to
       fail, R4-5). Model test
       ``test_depth_follows_the_alignment`` at SKEW 0 and 12, front-end
       bench (depths 0 to 14), ``deskew`` proofs at the full size. A move by
       +1 at ``SKEW`` 0 (FIFO depth 0) is reached in the model test and the
       unit benches only
   * - R4-5
     - A pair picks its alignment at 0.4 UI off while the shared phase is
       still moving and ends on the worse alignment.
     - Medium
     - The check starts once the reference loop has settled (acquired in
       the master role, released, in its last gear and a settle time in the
       slave role) and repeats with hysteresis until the DFE starts.
     - Model tests of the settle time, hysteresis and dwell, ``snr.py
       --half-skew --against-bound`` at 1, 30 and 100 m on seeds 1 to 3
       (every move to the better alignment, none where the bound wants
       none) and slow ``test_align_depths``. Right
       after a move by -1 the gain rises faster than DFE tap 1, and in
       shortened start-ups a moved pair fails to retrain in three of seven
       start windows (``dv/targets/README.rst``, A rising gain after a move
       by -1, README known issues)
   * - R5-1
     - Master role with a reference pair that is still held. The acquisition
       counter counted every enabled window, and a held loop sits at
       ``d = 0``, so ``PHASE_ACQUIRED`` set before the release, held ``I`` at
       0 and slew-limited the follower, which then never reached the other
       half of the symbol between two search steps.
     - High
     - Acquisition counts only the windows in which the loop runs, and a
       search step clears the count.
     - Model tests ``test_a_held_loop_is_never_acquired`` and
       ``test_acquisition_holds_the_integrator``, timing unit bench (random
       follower runs against its model)
   * - R5-2
     - ``TED_GEAR.STEP = 0`` read literally left the loop at the gains of
       gear 0 and never set ``FREQ_LOCKED``.
     - Medium
     - Stated: with ``STEP = 0`` every window uses ``TED_KP`` and
       ``TED_KI`` and every gear counts as the last.
     - Model test ``test_gears_narrow_the_loop_and_set_freq_locked``, timing
       unit test ``loop_with_gears``
   * - R5-3
     - Two pairs decide alignment moves four windows apart and a
       coefficient-window write is carried at both, so it completes after
       the interface's bound. A realignment next to them adds more carries.
     - Medium
     - A write is carried only by the event that concerns its tap. A
       realignment carries the echo and NEXT writes and an alignment move
       only the FFE and DFE writes of its own pair. Realignments are at least
       19 windows apart and two moves of one pair at least 30, so no write
       waits twice. The realignment's qualify block still skips the FFE and
       DFE updates read in ``S - 2`` and ``S - 1``, which the line move does
       not concern. That costs two windows of their adaptation at each
       realignment and was left, because the same qualify gates the MSE
       average and comes from the slicer.
     - LMS unit tests ``window_moves_four_apart`` (moves of two pairs four
       windows apart, three of them next to a realignment) and
       ``window_align``, the completion-bound assertion of
       ``lor_lms_coef_chk``, and the readback proof (``make formal``,
       ``coef_readback``) with alignment blocks free
   * - R5-4
     - With ``DURATION_DFE`` under 3 a move decided in the last NEXT window
       lands in the export state and changes the DFE taps that software
       reads for the partner's precoder.
     - Medium
     - Fixed with R8-2. The DFE state ends only when no move or return is
       in flight and no pair's gain following runs, so the move lands in the
       DFE state and export begins on the moved taps.
     - ``test_align_export.py`` (the move case)
   * - R5-5
     - In the master role ``TED_ACQUIRE = 0`` never sets
       ``PHASE_ACQUIRED``, so the alignment check never starts.
     - Low
     - Stated in the Acquisition section.
     - Document change
   * - R5-6
     - The gear counter's value after software raises ``TED_KI`` past the
       last gear was not defined.
     - Low
     - Stated: the counter counts only while a shift is possible and so never
       passes ``STEP - 1``.
     - Timing unit test ``slave_gears_step_up``
   * - R5-7
     - ``DURATION_AGC`` under 19 lets echo updates read regressors during
       the walk back after a restart, one or two symbols off.
     - Low
     - The AGC state that a restart begins lasts at least 19 windows
       whatever ``DURATION_AGC`` holds, so the walk back (last move held
       from ``W + 6``) ends 13 windows before the first echo update is read
       in ``W + 19``. The AGC state entered from idle keeps its plain
       duration, because the line offset is then 0.
     - Sequencer unit test ``restart_agc_floor`` (restarts with
       ``DURATION_AGC`` 0, 1, 18, 19, 20 and 30, restarts inside the
       stretched state, duration writes under it, a retrain into AGC),
       assertions ``a_restart_agc_floor``, ``a_restart_agc_end`` and
       ``a_plain_agc_end`` of the sequencer checker, model tests of
       ``test_model_restart.py``
   * - R5-8
     - A diagnostics search started during the walk back reports a tap of
       the old offset with the new one.
     - Low
     - Not fixed. Listed in the README known issues. The search reads the
       taps in ``lor_mon_diag`` and the offset in its distance, so the fix is
       a search that starts once the line offset equals the follower's
       position, outside the LMS engine and the window.
     - None
   * - R5-9
     - In the slave role the search step moves the code by exactly half the
       code range, which has no short way round.
     - Low
     - Stated in the interface: the AFE takes that change toward the new
       code, and the channel model does so.
     - Slave-role target runs
   * - R5-10
     - Only a least AFE latency was stated, and a longer one puts the 100 m
       echo outside the span at every offset.
     - Low
     - The interface states 4 to 5 symbols.
     - Document change

Review of the symbol alignment
------------------------------

A reviewer with only the requirements, the plan, the specification and the
interface document worked the symbol alignment rules through window by
window (moves at deskew depths 0 and 12, moves next to realignments,
restarts, retrains, quiet, soft reset, window accesses and updates around a
move, the settle conditions and the check's hysteresis) and found R6-1 to
R6-10. No case was run for the review itself. The cases that held are not
listed here: depths within 0 to 14 and 16 entries, updates in flight, window
writes carried from ``T_d + 1``, restart, retrain, quiet and soft reset around
a move, and overlapping blocks.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - Master role. A move whose depth change lands on the edge of a forward
       realignment's missing write (or a backward one's double write) sets
       one FIFO to its new depth while the other three are a symbol short
       (or over), so no second read drains it and that lane stays a symbol
       off into data mode. At depth 14 the next backward realignment then
       needs 17 entries.
     - High
     - Not fixed. Listed in the README known issues. The fix is to carry the
       move down the write side as a realignment is carried (a placeholder
       for -1, a skipped write for +1, at the edge that writes the first
       index decided on the moved taps), or at least to step the read
       pointer by the change in depth.
     - None. Moves come before data, and the master role rarely crosses in
       training, but nothing forbids it
   * - R6-2
     - A pair that slides back after a move by -1 decides on its old
       alignment while ``ALIGN`` reads -1, so its lane is a symbol late at
       the PCS. The check asks for -1 again, which is refused, and the
       export check and MSE alarm see a good pair.
     - High
     - Fixed in the specification (Symbol alignment, Return after a failed
       move). A pair at ``a_p = -1`` whose DFE tap 1 falls below 1792, or
       whose MSE stays high after the move (a stall), returns to
       ``a_p = 0`` with the taps that the move dropped and is not moved
       again until a restart, and ``ALIGN_DONE`` waits in the DFE state
       until ``h_p`` is 0, so a pair whose move fails early in the DFE state
       still returns. The check asking for -1 again is not enough, because a
       slid-back pair's precursor often stays short of ``-L * MINUS`` until
       the check stops. The first form of the return changed only the depth
       (see R7 below)
     - ``test_model_slide_back.py``, the two-sample case with ``LEVEL`` 0
       (``dv/targets/README.rst``, Return after a failed move),
       ``align_starts.py``, ``test_align_slide`` and the checker assertions
       of ``lor_align``. Not run on the return with the saved taps
   * - R6-3
     - After a move by -1 the gain loop raises the gain by the ratio of the
       two samples within about 150 windows, while DFE tap 1 needs over
       1,000 windows, so the eye closes before tap 1 follows.
     - High
     - DFE tap 1 follows the gain in eighths for 4,095 windows after a move
       by -1 (specification, The move).
     - Model test ``test_model_gain_race.py``, ``align_starts.py``
       (pair-skew stimulus held at 7 of 7 starts, 3 of 7 before) and
       ``test_align_short``, which moves bit-exact but still fails its
       decision check (README known issues). The slicer unit bench has no
       case of the rule yet
   * - R6-4
     - ``FREEZE`` does not stop a move, so a burst read of a frozen FFE or
       DFE can straddle a move and read one word twice.
     - Medium
     - Not fixed. Listed in the README known issues. The fix is no active
       check while ``GROUP_FFE.FREEZE`` or ``GROUP_DFE.FREEZE`` is held.
     - None
   * - R6-5
     - Right after a move by +1 tap ``M + 1`` holds the old main value, so
       the ``f - g`` condition is met at once, and a stale precursor can
       send the pair back by -1.
     - Medium
     - Not fixed. Listed in the README known issues with the move by +1
       that does not retrain.
     - ``test_align_plus`` (expected to fail)
   * - R6-6
     - ``GROUP_DFE`` resets with ``START`` 3, while the sequencer table read
       as if the DFE started in the DFE state.
     - Medium
     - The specification now says that the table gives the order and that
       the reset values start the DFE with the FFE.
     - Document change
   * - R6-7
     - A move runs its lane one symbol off for the deskew depth plus 3 to 5
       windows and then repeats or skips a second symbol, where the
       interface promised one repeated or skipped symbol.
     - Low
     - Not fixed. Training carries no data. The write-side rule of R6-1
       would remove it.
     - None
   * - R6-8
     - A window write served in ``T_d + 1`` is overwritten, cleared or moved
       to the next address by the move, with no row in the interface.
     - Medium
     - Not fixed. Listed in the README known issues. The interface needs the
       row, or the carry could start from slots in ``T_d``.
     - None
   * - R6-9
     - The slave-role settle condition reads "released", which never sets
       with ``TED_HOLD.LEVEL`` 0.
     - Low
     - Not fixed. Listed in the README known issues. It should use the
       term of ``FREQ_LOCKED`` (``LEVEL`` 0 or released).
     - None
   * - R6-10
     - ``CTRL.REF_PAIR`` written outside idle is forbidden only in the
       specification, and a pair that has moved can then become the
       reference with ``a_p`` not 0.
     - Low
     - Not fixed. Listed in the README known issues.
     - None

The return after a failed move
------------------------------

The return of R6-2 first changed only the deskew depth. A pair that slid
back kept taps that had adapted on decisions fitting neither alignment and
recovered very slowly, and a pair that stalled at ``a_p = -1`` with a large
error and DFE tap 1 above 1792 was never caught. The return now also catches
the stall and brings back the taps that the move dropped, saved at the move
edge (specification, Symbol alignment, Return after a failed move). We
worked the new rules through window by window as for R6: a return next to
the first DFE window, the end of the DFE state and a restart, window writes
and updates around its edge, a stall near the end of the gain following and
a second return. No case was run for this. The cases that held are not
listed here: writes carried from ``T_r + 1`` and ``T_r + 2`` and served one
round later, updates read up to ``T_r`` landing before the edge, the follow
write-back read in ``T_r``, a return dropped by a restart (its block and
carry apply and ``z_p`` clears with ``a_p``), and a second return, which the
block keeps out of ``T_r + 1`` and ``T_r + 2`` where ``a_p`` still reads -1.
R6-1, R6-4 and R6-7 apply to a return as they do to a move.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - A return decided in the window in which the condition of
       ``ALIGN_DONE`` is first met is not in flight there. For example, in
       the first DFE window every ``h_p`` is 0 and DFE tap 1 of a pair at
       ``a_p = -1`` falls under 1792. ``ALIGN_DONE`` then reads 1 from
       ``T_r + 1``, while ``ALIGN`` and the pair's taps change only at the
       end of ``T_r + 2``, so software that reads ``ALIGN`` right after
       ``ALIGN_DONE`` can read -1. The return that changed only the depth
       set ``a_p`` in ``T_r + 1`` and had no such gap.
     - Low
     - Fixed. A window in which a return is decided does not set
       ``ALIGN_DONE`` (specification, Final choice, restart and retrain),
       one term in its next-state logic, so ``ALIGN`` stays final while
       ``ALIGN_DONE`` reads 1.
     - ``a_done_waits_return`` in the checker of ``lor_align`` and the
       ``lor_align`` unit bench
   * - R7-2
     - A DFE state that ends within about 4,095 windows of a move by -1
       (short phases, or a DFE phase that ends on convergence) leaves that
       pair's ``h_p`` above 0, so ``ALIGN_DONE`` is not set in the DFE state
       and a return can be decided in its last two windows. With the export
       check passed or off, the return lands in the first two export
       windows. The FFE and DFE taps then change after ``EXPORT_READY``, a
       DFE burst read started on ``EXPORT_READY`` can straddle the change,
       and a data-switch pulse sampled in those windows takes
       ``a_p = -1``.
     - Low
     - Fixed with R8-2. The DFE state waits until the gain following has
       run out or a return has cleared it, and until the return has landed.
     - ``test_align_export.py`` (the return cases)
   * - R7-3
     - Software writes a precursor of a pair after its move by -1, and the
       move fails later. The return restores the copy taken at the move
       edge, so the write is lost although it completed.
     - Low
     - Stated in the specification (Return after a failed move). A window
       write to a pair's FFE or DFE in training also meets the move itself,
       which shifts or clears the taps.
     - Document change

A failed move and the end of the DFE state
------------------------------------------

Two faults of the return were found after it was built. A pair whose move by
-1 failed stayed on its old alignment until a restart, and on the two-sample
channel of the 1 m example that alignment cannot carry data. A move or
return decided in the last windows of the DFE state (or of a short NEXT
state) landed in export, after ``EXPORT_READY``. A returned pair now retries
its move once under an MSE of ``2^12``, and the DFE state ends only when the
alignment is quiet (specification, Symbol alignment, Return after a failed
move and Final choice, restart and retrain). A reviewer with only the
requirements and the specification then worked the new rules through window
by window: a retry next to another pair's return, a restart or a line-block
restart, a restart inside the wait, a retrain into the DFE state, a retry
whose dwell runs past the DFE duration, ``DURATION_DFE`` 0 and 1, ``LEVEL``
above and below 12, the reference pair, quiet and refresh and the master
role. No case was run for the review. The cases that held are not listed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - Slave role, ``ALIGN_CTRL`` with ``LEVEL`` 0, two-sample channel. A
       pair moves by -1 right after the settle time, while its error is
       large, and the move stalls or slides back. The return brings it back
       to alignment 0 and its check stays off until a restart, so it exports
       on the alignment whose precursor floor (about 600) the link budget
       cannot carry, and its data lane decides many symbols wrong.
     - High
     - Fixed. A returned pair retries its move once when its MSE is under
       ``2^12``, also in the DFE state, and holds ``ALIGN_DONE`` open while
       it waits. A second return ends its check until a restart.
     - ``test_align_retry.py``, the ``lor_align`` unit bench and the model
       tests of the retry
   * - R8-2
     - A move decided in the last NEXT window with ``DURATION_DFE`` under
       3 (R5-4), or a return decided in the last two DFE windows, which the
       return with the taps widened to every DFE state that ends within
       4,095 windows of a move by -1 (R7-2), lands in export. DFE taps read
       on ``EXPORT_READY`` are then stale, and the data switch takes an
       alignment that changes one or two windows later.
     - High
     - Fixed. The DFE state ends, by duration or convergence, only at the
       edge of a window in which no move or return is decided or in flight
       and every ``h_p`` is 0.
     - ``test_align_export.py``, the ``lor_seq`` and ``lor_align`` unit
       benches and their checkers
   * - R8-3
     - The first bound given for the wait, ``4 * 4,098`` windows, missed
       that a slide-back can be decided in the window in which the gain
       following runs out, which adds three windows to every link of the
       chain.
     - Low
     - Document change. The specification gives ``4 * 4,101`` windows.
     - Document change
   * - R8-4
     - ``MSE_SHIFT`` 10, ``DURATION_DFE`` 600, a move by -1 in the last NEXT
       window. The wait takes the DFE state past ``S`` windows, so the export
       check now applies to a DFE phase that would have exported unchecked,
       and it can restart the start-up.
     - Medium
     - Stated in the specification (Convergence). The check is decided on
       the values of the window in which the phase ends, as for any phase.
       After ``S`` DFE windows the average no longer carries the
       residual-mode errors that the exception is for.
     - Document change
   * - R8-5
     - A stall return late in the DFE state starts at an MSE of at least
       ``2^17``, and the DFE state does not wait for its retry, so the pair
       exports on its old alignment.
     - Low
     - Stated in the specification (Return after a failed move). Nothing
       bounds how long the error takes to come down, so the wait would be
       unbounded. The export check restarts the start-up when the error is
       above ``MSE_THRESH_DATA``. Listed in the README known issues.
     - None
   * - R8-6
     - The first text said that ``ALIGN`` and the DFE taps do not change
       from the first export window on. The DFE update read in the last DFE
       window lands in the first export window.
     - Low
     - Document change. The interface states that every DFE read served
       from the first export window on returns the final value, which the
       slot of each tap guarantees (Coefficient window, Reads).
     - Document change
   * - R8-7
     - Sentences made untrue by the wait: the exact phase length of the
       Sequencer section, the DFE row of its table, the start-up budget's
       longest start-up, a bound of two moves by -1 per pair (a pair can go
       from 0 to +1 and back), and ``z_p`` called a flag.
     - Low
     - Document change
     - Document change
   * - R8-8
     - "The DFE phase ends at the first later quiet edge" could mean the
       first quiet window after a rule once held, or the first quiet window
       in which a rule holds again. A duration raised during the wait gives
       different end windows.
     - Low
     - Document change. The phase ends at the first quiet window in which a
       rule holds on that window's values, which the sequencer does anyway.
     - The ``lor_seq`` unit bench
   * - R8-9
     - "Quiet" names the state of the sequencer too, and the retry was
       called a move by -1 although the check can decide +1 for it.
     - Low
     - Document change. Both are stated in the specification.
     - Document change
