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
       map through a realignment. The top-level ``skewed_swap`` case cannot
       reach a crossing yet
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
     - Start-up target on the model (``make targets``), which reaches the
       data state in time but is missed because the 100 m link does not
       converge (README known issues). The 1 m closed-loop link check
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
     - FFE and output-side unit benches, model tests of the path length.
       The top-level ``path_length`` case is marked slow and expected to
       fail, because it cannot reach a crossing yet
   * - DR-9
     - The phase jitters around a symbol boundary. A shift down drops tap 0,
       the shift back zero-fills it, a tap that crosses into the tail loses
       its low bits, and two crossings within the AFE latency need two
       pending shifts.
     - High
     - Crossing hysteresis, the code is held for the AFE latency after a
       crossing, and a guard copy of the dropped tap and of the full-width
       boundary tap restores a reverse shift exactly.
     - Canceller unit tests ``shift_rules`` and ``shift_stream`` (restore,
       zero fill, boundary guard, 55 random realignments against the
       convolution), timing unit tests of the hold and hysteresis, model
       tests, and top-level ``test_master[hold_forward]`` (two forward
       realignments, bit-exact). No top-level test crosses back yet
   * - DR-10
     - A clip freeze holds qualify low while software writes echo tap 40.
       The update is skipped, so the write is lost and APB still answers
       OKAY. The same happens in quiet, for frozen groups and fixed taps.
     - High
     - An APB write owns its slot's write-back whatever qualify, freeze or
       group state say, and a write that would straddle a shift moves to
       the next round.
     - LMS unit bench (``window_collisions``, ``window_frozen_groups``,
       ``window_unqualified``), the write-ownership assertions of the LMS
       checker, the bounded readback proof and the top-level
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
     - Output-side unit bench (second reads, placeholders), the bounded
       ``deskew_realign`` proof at a largest depth of 2, model test of two
       backward realignments. No top-level test yet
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
       FFE gap. No top-level backward realignment yet
   * - M-2
     - An LMS update read in window ``S - 2`` writes in slot 2 of window
       ``S - 1``, at the same edge as the canceller shift, so the written
       value and the shifted value collide.
     - High
     - Qualify is low from ``S - 2``, and coefficient window writes served
       in ``S - 2`` and ``S - 1`` wait one round.
     - LMS unit test ``window_realign``, checker assertion that no write-back
       lands in ``S - 1`` or ``S``
   * - M-3
     - A forward realignment is followed, after a start-up restart, by a
       backward one. The end guard still holds the tap dropped before the
       restart and would bring it back into the cleared canceller.
     - Medium
     - A realignment restores only when the previous one went the other way
       with no restart between them, and ``lor_ted`` sends that flag.
     - Canceller unit tests of restore and zero fill, timing unit tests of
       the restore flag over a restart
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
     - Not fixed (known issues)
     - ``bound.py``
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
     - The guard is the old head tap, used only while the first tail tap
       still holds the value converted into it.
     - Canceller unit tests, model tests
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
     - A crossing restores only while a timer of enabled windows since the
       last realignment is below 1023.
     - Model test ``test_restore_only_soon_after_the_previous_realignment``,
       timing unit test ``restore_only_soon_after``
   * - L-3
     - A restart decided before the previous restart's clear round had ended
       replaced that round in the model and in the LMS checker, while the
       engine made both, as specified.
     - Medium
     - The model and the checker keep one clear round per restart.
     - Model test ``test_a_restart_inside_a_clear_round_keeps_that_round``,
       top-level ``restart_in_clear_round``
