# Top-level testbench

The `lortb` package wraps `lor_top` in a pyuvm environment on cocotb 2.1. One
cycle loop (`pins.PinLoop`) drives every input at the falling edge and reads
every output 700 ps later, just before the next rising edge, so what the bench
reads is what the design samples. The strobe rebuilds the slot and window of
each cycle, and all agents work from that time base:

* The AFE agent draws word `n` from the channel in slot 1 of window `n - 1`,
  with the PGA and phase codes that the design held in window `n - 4`.
* The PCS agent draws our transmit word `n` in the transmit mode held in window
  `n - 1`, drives `pcs_lpi_i` and the data-start pulse with the word they belong
  to, and reads the receive outputs in slot 0 of every window and again in
  slot 1, where a second symbol follows a backward realignment.
* The APB agent is a small cycle-exact driver, because a test must be able to
  finish a write in a chosen slot and start a transfer in the cycle that
  `rst_n` rises. cocotbext-apb queues transfers from its own coroutine and
  cannot do either.
* The scoreboard steps the bit-exact model once per window with the words the
  design captured and compares every output. A register write reaches the
  model in the window in which the datapath starts to use it.

When the model reaches export, the environment asks the link partner for the
announcement word and pulses `pcs_data_start_i` with that word.

## Rules the bench checks

The specification leaves a few timings open. The bench uses the readings below.

| Item | Rule |
| --- | --- |
| Window outputs | State and transmit mode constant over the three slots. The receive outputs may change once, in slot 1 with a second read, and slot 2 repeats slot 1 |
| Outside windows | Idle values in reset and in the cycles before the first strobe |
| Soft reset entry | Outputs idle from the third cycle after the setting write completes |
| Soft reset release | First strobe five cycles after the cycle in which the clearing write completes |
| Writes before the first strobe | Used from window 0, or from window 1 when completed in the first strobe cycle |
| `irq_o` | Registered, so slot 2 of each window shows the registers of slot 1 |
| Interrupt events | A W1C in the window of an event of the same bit leaves that bit unchecked until the next W1C |
| Status reads in reset | STATUS reads 0, the others read the model's reset values |
| `pready_o` | Low in every cycle of `rst_n` low, at least one wait state for a setup phase sampled at the first edge after release |
| Coefficient window | The first access cycle is cycle A of the request. The model gives PSLVERR, the completion cycle and the read word |
| Window access in datapath reset | PSLVERR and read data 0, with no wait state once the reset has settled |
| Window access before the first strobe | `DP_READY` is high from the cycle before the first strobe. An access set up earlier ends with `PSLVERR`, read data 0 and no wait state, except that after `rst_n` wait states are allowed until `pready_o` has been high once. An access set up in the cycle before the strobe is served, with cycle A in the strobe cycle (slot 2 of window -1 in the model's count) |

## Channel options

The closed-loop tests build their channel from `lorchan` with a few options on
top of the Category 5e link. `pair_delay` delays the far-end signal of each
pair by a number of symbols, `reflections` places connectors at given
distances, `quiet()` silences the partner and lets our echo drift over a span
of words, and `partner.force_levels()` picks the partner's PAM-16 levels.
`master=True` puts us in the master role, where the phase code places every
word against our own transmit grid and moves echo and NEXT with it, and
`far_step()` jumps the partner's phase by a fraction of a symbol at a given
word, and `far_ramp()` spreads such a jump evenly over a span of words. `dv/tests/test_channel_options.py` checks each option against a direct
computation on the plant.

## Tests

| Test | Size | Content | Wall time |
| --- | --- | --- | --- |
| `test_scoreboard_self_check` | reduced | Word 45 is changed for the model only, the mismatch must show in window 60 | 1 s |
| `test_registers` | reduced | Reset values, RW fields with strobes, walking ones, W1C, PSLVERR, interrupts, reset with first-cycle accesses | 10 to 30 s |
| `test_resets` | reduced | Hardware and soft resets in mid-traffic and in every state, first-cycle accesses, word 0 after every reset | 15 to 45 s |
| `test_random_closed_loop[1-4]` | reduced | 4,000 windows on a 1 to 10 m channel with random skew, map, polarity, clip bursts, impulses and low-power requests | 50 to 150 s |
| `test_pair_skew_startup` | reduced | Pair 1 two and a half symbols behind the reference pair, pairs 2 and 3 by a half and one and a half, deskewed by `SKEW`. Short start-up and 1,200 data windows in data mode on every pair | 92 s |
| `test_align_depths` (slow) | reduced | Pair 1 twelve and a half symbols and pair 2 half a symbol behind the reference pair on 1 m, deskewed at `SKEW` 0 and 12. Start-up of about 82,000 windows with `ALIGN_CTRL` 0x0014_0541 (ENABLE, DWELL 4, MINUS 5, LEVEL 0, PLUS 20, SETTLE 0). Both pairs move by -1 in the FFE or NEXT state (FIFO depths 2 and 14), `ALIGN` read on both sides of each move, `ALIGN` and `ALIGN_DONE` in data mode, 99 % of the last 800 data decisions of every pair match the partner and every lane carries the partner symbol that the channel's deskew at the end puts there (see below) | 845 to 869 s processor, 83,270 windows (moves in windows 39,794 and 39,850, data from 82,068, channel deskew 13 / 0 / 12 / 13 at the end) |
| `test_align_short` | reduced | The same moves in a short start-up with the timing loop never started: pair 2 arrives 0.63 of a symbol before the reference pair and pair 1 twelve symbols after pair 2, `SKEW` 12 / 0 / 12 / 12, fast canceller and FFE steps and `ALIGN_CTRL.MINUS` 7. Pair 2 moves by -1 in the FFE state and pair 1 in the NEXT state, the checks of `test_align_depths` apply and the channel's deskew must still be the one written, so every lane carries the same partner symbol. Pair 1 moves late, and the DFE state now waits until its gain following has run out, so it retrains before export and every lane decides all its data symbols right (the case failed while export could follow the move within 4,095 windows) | 173 s wall, 16,525 windows (moves in windows 8,383 and 11,215, data from 15,323) |
| `test_align_plus` | reduced | Pairs 1 and 2 arrive 0.72 of a symbol after the reference pair and pair 1 twelve symbols later still, `SKEW` 12 / 0 / 12 / 12. Short start-up with the timing loop running from the FFE state at `TED_KP` 6 and `TED_KI` 16 (`LOOP_GAIN` 0x1006_060A), a 16,000-window FFE state and `ALIGN_CTRL` 0x0002_0041 (ENABLE, DWELL 4, MINUS 0, LEVEL 0, PLUS 2, SETTLE 0). The loop moves the phase until the two pairs' trained sample lies ahead of a larger one, and both move by +1 in the FFE state (FIFO depths 0 and 12). The checks of `test_align_depths` apply. Marked expected to fail: the moved pairs' digital gain runs down to 0 and they decide 7 % of the partner's symbols right, with the design matching the model in every window (README known issues) | 214 to 230 s wall, 218 to 241 s processor, 24,762 windows (moves in windows 15,026 and 17,382, data from 23,560, channel deskew 13 / 0 / 12 / 13 at the end) |
| `test_quiet_after_drift` | reduced | Quiet with a silent partner while our echo drifts by 3 %, then refresh with the MSE alarm armed at four times the settled MSE. No retrain, restart or alarm | 96 s |
| `test_modulo_wrap` | reduced | 400 partner symbols of +15 and -15 in data mode, soft values beyond the modulo boundary on every pair | 80 s |
| `test_link_after_full_startup[...]` (slow) | reduced | The three cases above on 1 m after a start-up of about 72,000 windows, where 99 % of the data decisions (and of the +15 and -15 symbols) must match the partner, every lane must carry the same partner symbol, and the drift must raise the MSE by half and the cancellers bring it back | not run |
| `test_master[cross_both_ways]` | reduced | Reference word held (see below). A backward crossing in data and the forward one straight back. Line offsets 0, -1 and 0, one read lost for the forward and one second read added for the backward realignment, one placeholder per lane with soft value and decision 0 | 30 s processor, 706 windows |
| `test_master[two_backward]` | reduced | Random taps written into the echo cancellers of pairs 1 and 2 and the NEXT cancellers of pair 1, then two backward crossings and one forward. Line offsets 0, -1, -2 and -1, every tap reads back unchanged, and in every window from the first crossing on the model's 16 estimates equal the convolution of the read-back taps with our transmit words at that window's line offset | 95 s processor, 3,589 windows |
| `test_master[frozen_round_trip]` | reduced | Every group held by a start state of 15 (FREEZE would hold the crossings too), random taps in every block of pair 3. Every tap reads the same after a backward crossing and after the crossing straight back | 60 s processor, 2,174 windows |
| `test_master[skewed_swap]` | reduced | Pair 2 twelve symbols ahead of the others, `PAIR_MAP` changed in export and again while a backward realignment is on its way out. Each pair's placeholder leaves exactly its depth in reads after an unskewed pair's | 25 s processor, 615 windows |
| `test_master[steady_code]` | reduced | Reset slew limit and deadband in data mode. Once `PHASE_ACQUIRED` sets, no reversal of the code in 3,000 windows. | 243 s processor |
| `test_master[path_length]` | reduced | A backward then a forward realignment (design review DR-8). The line offset returns, the outputs return to one read per window and index `n` leaves in window `n + 12 + d_p - a_p` | 30 s processor, 900 windows |
| `test_master[hold_search]` | reduced | A held loop flips phi by half a symbol. The code walks between two phases 512 codes apart and rests within the deadband of each, with no realignment, no line move and no `LINE_BLOCK` | 139 s processor |
| `test_master[blocked_edge]` | reduced | Backward crossings to a line offset of -2, where the next one is blocked. In data `STATUS.LINE_BLOCK` holds and the LINE_BLOCK interrupt fires, with no restart. An MSE-alarm retrain into echo then restarts the start-up on the same block, and the offset walks back to 0 from the fifth window after the restart window | 83 s processor, 2,699 windows |
| `test_master[blocked_startup]` | reduced | Reference word held at -100 from the echo state, which the loop runs from. Two forward crossings in echo to a line offset of +2, where the next one is blocked. `STATUS.LINE_BLOCK` is held in the restart window only, the LINE_BLOCK and RESTART interrupts fire, `RESTARTS` reads one start-up restart and the offset walks back to 0 | 107 s processor, 3,230 windows |
| `test_master[cross_both_ways_link]` (slow) | reduced | The working 1 m link in the master role (data from about window 22,600) with the code near 1004 at a line offset of -1. Far-end ramps of one code per 32 windows until the loop crosses forward, then back. Line offsets, read counts and placeholders as above, and 99 % of the last 500 decisions of every pair match the partner after each crossing | 677 s processor, 28,609 windows (forward crossing in window 24,275, backward in 27,746, at least 99.2 % of the decisions right after each) |
| `test_master[path_length_link]` (slow) | reduced | The same working link and ramps, a forward then a backward realignment. The line offset returns, one read per window again with index `n` leaving in window `n + 12 + d_p - a_p`, and 99 % of the last 500 decisions of every pair match the partner | 645 s processor, 27,538 windows (forward crossing in window 24,275, backward in 26,574) |
| `test_slave_ppm` (slow) | reduced | Slave role on 1 m with the partner 100 ppm fast, short start-up with the acquisition and the gears off and the loop running from the FFE phase, then data mode until the code has wrapped twice, counted on the code taken the short way round. Marked expected to fail: one wrap (window 18,993) by window 40,126 on this landing's RTL | 480 s processor |
| `test_acquisition` (`slave_acquisition`, `master_acquisition`) | reduced | Slave role on 1 m with the partner 100 ppm fast, `TED_FREQ` 300 and a gear step of 400: PHASE read over APB in every window must show gear 0 before the predicted shift windows and the next gear after them (qualified acquisition windows counted from the ADC words' clip block), a still code before the acquisition start and a moving one after it, and no `FREQ_LOCKED` before the release. The same programming in the master role keeps the code still through the echo state | 27 s and 22 s |
| `test_startup_restart` | reduced | A failed export check restarts from AGC. `RESTARTS`, the RESTART interrupt, PGA, phase and gain reset values and sampled taps of every block read 0 after the clear round | 56 s |
| `test_interrupts` | reduced | Every `IRQ_STATUS` source but LINE_BLOCK raised and cleared, and a CLIP event in the cycle of its W1C | 23 s processor |
| `test_retrain_in_switch_window` | reduced | The interrupts case with a 40-window DFE phase and `MSE_CTRL` 3: the export check restarts the start-up once, and the MSE alarm then retrains from data inside every pair's switch window, whose errors must stay unqualified | 54 s |
| `test_noisy_startup_restart` | reduced | Short start-up at the reset thresholds on a channel with raised noise (`noise_db` -20 in this test only): the export check fails and the start-up restarts from AGC | see the test |
| `test_coefficient_window` | reduced | Writes meeting updates, in a clip freeze, to a frozen group and in quiet, refused taps, addresses outside the blocks, every tap read, access phases within 17 and 18 cycles | 57 s |
| `test_held_history` (`retrain_history_ffe`, `_next`, `_dfe`, `retrain_echo_dfe`) | reduced | Short start-up to data mode on random words, every DFE tap written through the window forty windows into data, then an MSE-alarm retrain into the FFE, NEXT or DFE state. The soft output and decision of the first training index after the retrain must take the held history a(m) to a(m-23), and a history one place off must give other values. `retrain_echo_dfe` adapts the DFE from the echo state and retrains into it, and all 96 DFE taps read through the window must follow the update rule with entry k of the held history (all +1 for a residual-mode index) | 9 to 13 s processor |
| `test_window_reference_pair` | reduced | In idle a `CTRL` write moves `REF_PAIR`, ending in each of the 12 round cycles, and a write to FFE tap 3 of the new reference pair starts in the next cycle. It must end with `PSLVERR` in its third access cycle and leave the tap as it was, and the same write to the pair that has just stopped being the reference pair must be accepted | 12 s processor |
| `test_acquired_after_refresh` | reduced | Master role, `TED_ACQUIRE` 8, quiet and refresh of 10 windows, then the reference pair's ADC word held at 1023 into data mode so that its clip block keeps the loop from running. `STATUS` must read 0x867 in the first data window and 0x8E7 from the second, with the loop idle | 13 s processor |
| `test_align_slide[4]`, `[8]`, `[18]`, `[26]` | reduced | Two-sample stimulus of `dv/targets/two_sample.py`: every pair but the reference pair sees a partner symbol as 12/64 and 22/64 of it in two ADC words, with short echo and NEXT and `ALIGN_CTRL.LEVEL` 0. Pairs move by -1 early in the FFE state, and every pair that moves returns after a stall (three returns per seed, windows 5,773 to 7,814). No pair reaches the retry level of `2^12` in this short start-up, so each stays at 0 and holds `ALIGN_DONE` open until export. Without the return some of them slide back (seeds 4, 8 and 26) or stall at -1 with an MSE above 100,000 (seed 18, pair 1), and the earlier return, which changed only the deskew depth, left seeds 4, 18 and 26 under 99 % (98.9, 86.2 and 92.4 %). When `ALIGN_DONE` sets, `ALIGN`, DFE tap 1 and `MSE_p` are read, and every pair still at -1 must hold tap 1 above 1,792 (the training level less an eighth). From the end of the block of the last move or return (or from `ALIGN_DONE` if that is earlier) every lane must decide 99 % of the partner's training symbols right, and in data its own symbol at least twice as often as any neighbour up to two places away, with the DFE taps read in export equal to the model's and `ALIGN` equal to the model's moves and returns. The data share is only 23 to 54 % on every pair, reference pair included, which the stimulus's echo sets (a run with no echo and the cancellers frozen decided every data symbol right), so the data check asks only that the lane carries its own symbol. The MSE is not checked against the other pairs, because a healthy reference pair ends the DFE state at up to 5.3 times the median of the others in the model (seeds 1 to 40, before the return took the taps back) against 7.7 times for the stalled pair | 190 to 200 s wall and 197 to 225 s processor each |
| `test_align_retry[4]`, `[8]` | reduced | The two-sample stimulus of `test_align_slide` with faster echo and NEXT steps (`GROUP_EC_HEAD` 0x0200_0707, `GROUP_NEXT` 0x0400_0909), which bring a returned pair's MSE under the retry level. Two pairs of each seed stall after their move by -1 and return (one of them in the NEXT state on seed 4). Every pair but the reference pair must end on `ALIGN` -1 with the exported DFE tap 1 above 1,792, decide 99 % of its last 800 training symbols right and carry its own symbol in data, besides the checks of `test_align_slide`. Without the retry the returned pairs ended at 0 with tap 1 between -132 and 158 | about 300 s each |
| `test_align_retry_long` (slow) | reduced | The retry case of seed 4 with a 60,000-window DFE state, so the cancellers converge before export. Its checks plus no wrong data decision on any lane from the end of the switch window on. With the retry off the model leaves the two returned pairs on 0, where they decide 0.09 and 0.52 % of the data symbols wrong | 676 s wall, 70,439 windows (retries in windows 12,499 and 13,367, data from 69,232) |
| `test_export_after_return[515\|516-tap\|align]`, `test_export_after_move[tap\|align]` | reduced | Slave role, random ADC words, FFE and DFE groups frozen. DFE taps and FFE taps 3 and 5 of pair 1 are written so that the check moves it by -1, and the DFE duration is set so that the stall test decides its return in the last or next-to-last DFE window (return cases), or `ALIGN_CTRL.ENABLE` is written so that the move is decided in the last NEXT window of a one-window DFE state (move cases). The partner announces in the first export window. `STATUS` is read in its slot 0, then at once the DFE tap served in slot 2 of the second export window (`tap`) or `ALIGN` in slot 2 of the first (`align`). Every DFE tap and `ALIGN` read from the first export window on must equal a second read 160 windows later in data, the taps must equal the written values after the move and the return, and the DFE state must last until three windows after the return decision. Before the DFE state waited for the alignment, four of the six cases read a value that changed after `EXPORT_READY` | 11 s each |
| `test_pslverr_timing` | reduced | A monitor checks `PSLVERR` in every cycle over about 700 transfers: reads and writes that succeed, every hole of the register map, window addresses outside the blocks, partial strobes, the main tap and the pinned precursor, window accesses with `DP_READY` low and across a soft reset, back to back and after idle gaps. `PSLVERR` must be high exactly in the last cycle of each transfer that the interface's tables make an error, and low in every other cycle | 24 to 28 s |
| `test_role_output` | reduced | `CTRL.ROLE_MASTER` written 0 to 1 and back in idle, ending in each of the 12 round cycles, between writes that must not move it. `afe_role_master_o` must change in the cycle that the copy rule gives, and equal the model's copy in every window | 7 to 9 s |
| `test_loop_quiet` (`master_quiet`, `slave_search`, `slave_running`) | reduced | Quiet and refresh in data mode with the timing loop running. The master-role follower, the slave-role hold search and a released slave loop on a constant detector stand through quiet and refresh (the slave phase turns by the integral only), `PHASE_ACQUIRED` clears and the loop runs again in data | 9 to 17 s each |
| `test_follow_drop` | reduced | Three moves of pair 1 forced through FFE tap 3 writes, the third by -1 while DFE tap 1 follows the gain from the second, with `T_d + 2` in round phase 0 and the gain more than an eighth below the reference. DFE tap 1 must read exactly 2048 << 8 after the move edge, so the follow write-back of window `T_d + 2` is dropped | 14 to 17 s |
| `test_switch_window` (`switch_window`, `retrain_before_switch`, `retrain_inside_switch`) | reduced | Large FFE taps with a step of 31, so that each qualified update takes one leak step and two window reads count the qualified errors. At `SKEW` 0, 3, 7 and 15 exactly 24 indices from `n_p` are unqualified, an MSE-alarm retrain before the switch ends the window at the first export window, and one inside it leaves the rest unqualified | 8 to 9 s each |
| `test_count_windows` (four counters) | reduced | A clip, an impulse, a start-up restart and an MSE-alarm retrain at known windows, with `COUNT_p` and `RESTARTS` read in every window around them. Each must step in the window that Interrupt events gives, with the interrupt pulse seen on `irq_o` | 2 to 3 s each |
| `test_gain_before_window_0` (five cases) | reduced | `GAIN_p` read in windows 0 to 3 after `rst_n` and after soft resets with `GAIN_INIT` written before, during and up to three cycles after the clearing write. Window 0 must show the copy held before the edge that starts it | 3 to 4 s each |
| `test_first_strobe_soft`, `test_first_strobe_hard` | reduced | Window reads and writes set up in every cycle from the release to four cycles after the first strobe, after a soft reset and after `rst_n`. A setup with `DP_READY` low ends with `PSLVERR`, read data 0 and no effect, and one from the cycle before the first strobe on is served in the cycle that the Coefficient window section gives | 7 to 8 s each |
| `test_output_fill` (`deep_change`, `one_short`, `change_back`) | reduced | `SKEW` changes in idle within 20 windows of a hard or soft reset, before the changed pair holds its new depth plus one, then a change once every FIFO is filled. The test computes the lanes itself from the ADC words: no read and the last symbol held on every lane while a pair is short, every pair realigned to its newest entries when reading resumes, and no gap at a filled change | 3 to 5 s each |
| `test_pair_map_copy` (`pair_map_copy`, `pair_map_at_release`) | reduced | DFE tap 1 of each pair marked in idle, `PAIR_MAP` changed with the write completing in each slot, then a read and a write of a lane's tap 1 with cycle A before and after the copy takes the map, and around a soft reset. The word read and the pair a write lands on (read back on every lane) must follow the copy held in the window of cycle A | 5 to 16 s each |
| `test_reference_tap_pinned_in_idle`, `test_reference_tap_released_in_training` | reduced | FFE tap 3 of pair 0 written while pair 1 is the reference pair, then `REF_PAIR` moved to pair 0 and back in idle. Every lane's soft value is checked against an idle FFE computed in the test and the tap reads 0 from the window whose copy holds the new `REF_PAIR`. The second case then trains on 3 m and must equal, from the pin on, a model that never took the write, with pair 0's tap 3 adapted from 0 | 5 s and 41 to 47 s |
| `test_clip_freeze` | reduced | A clip burst in round phase 2 on pair 1 in the DFE phase. No tap of the pair moves while it is frozen and every tap moves in the round after | 28 s |
| `test_diag_reflections` | reduced | Connectors at 2.5 m (head bank) and 7 m (tail bank), two searches after 5,000 echo windows checked against the channel's placed reflections | 66 s |
| `test_diag_reflections_full` (slow) | full | The same with connectors at 10 m and 60 m of a 100 m link | fails (expected): pair 3 reads `DIAG_TAP` 127 against the channel peak at 126, 477 s of simulation |
| `test_full_100m_30k` (slow) | full | The first 30,000 windows on the 100 m channel | 7 to 17 min |
| `test_full_10m_startup` (slow) | full | Reset to data mode on the 10 m channel with short phases | about 6 min |

The alignment cases read `ALIGN` over APB in every window in which the model's
check counts towards a move, so the scoreboard's comparison of each read pins the
design's move window. Their lane check does not trust the symbol that the bench
computes for a lane. For each pair it searches offsets -3 to 3 around the partner
symbol whose largest pulse sample lands in the cursor word, scored against the
partner's levels, and takes the offset that at least 99 % of the last 800 data
decisions match. A lane must then carry that symbol shifted by the lead that
follows from the channel's own deskew at the end against the `SKEW` written at
idle. The alignment drops out of that lead, as the deskew FIFO takes
`SKEW + 1 - a_p`. In `test_align_depths` the timing loop moves the phase after
`SKEW` is written, so the channel can end on other depths than the ones written,
and a lane then runs a symbol ahead or behind by exactly that difference.
It ends on 13 / 0 / 12 / 13, and 13 lies past the largest `SKEW`, so lanes 0 and 3
run one symbol ahead of lanes 1 and 2 in that case.
`test_align_short` keeps the phase still, so there the lead must be 0 on every lane.
`test_align_plus` moves the phase as `test_align_depths` does and also ends on
13 / 0 / 12 / 13.

The short crossing cases hold the reference pair's ADC word at a level the test
picks, with `GAIN_INIT` 256, every group and the BLW loop held off, `TED_KP` 0 and
`TED_CTRL.TARGET` 0. The slicer then sees eight times the word on that pair, so
the detector reads a constant that follows from the slicer and detector formulas
of the specification:

| Held word | Slicer input | Detector | Follower |
| --- | --- | --- | --- |
| 64 | 512 | 0 while the pair is still in training | still |
| 200 | 1600 | 0 in data mode | still |
| 300 | 2400 | -56,832 in data mode | one code back per window |
| 400 | 3200 | +156,672 in data mode | one code forward per window |
| -100 | -800 | +409,600 in the echo state, where the error is the slicer input | one code forward per window |

The other three pairs carry the 1 m channel. This makes a crossing a matter of
tens of windows and a whole symbol about 1,040 windows, so the cases fit in
`make test`, but the link itself is not working in them. The working link is
covered by `cross_both_ways_link`, whose loop follows a far-end ramp of one code
per 32 windows with a lag of 20 to 50 codes. It does not follow a ramp of one code
per 16 windows over a whole symbol (the link is lost after about 150 codes in the
model), so two crossings in the same direction are not run on the working link.

So that a wrong line move shows at the ports, the short crossing cases read
`PHASE` over APB in every window from each crossing window `C` to `C + 8` and
from each restart window `W` to `W + 8`, and check the design's line offset
there against the walk the specification gives. From the export state on they
also write nonzero echo, NEXT and FFE taps on pairs 1 to 3 (and again after the
clear round of a restart), so the cancellers' estimates reach the compared
outputs. With the model's line moved one window late, `cross_both_ways`,
`skewed_swap`, `path_length` and `blocked_edge` fail at the `PHASE` read of the
shift window, and `cross_both_ways` and `path_length` also fail on the soft
output with the `PHASE` reads turned off.

Wall times exclude the Verilator build, which takes several minutes per size.
Each run appends its wall and processor time to `top_wall_times.txt` in the
build root. The processor time is the simulator's own, so it is the better
guide to a case's cost on a shared machine.

## Functional coverage

`lortb/coverage.py` samples the ports, the register reads and the model's
outputs of every compared window, never the design's internals. The scoreboard
compares every port with the model before the coverage sees the window, so the
model's values stand for the ports there. Each run writes its bins to
`coverage_<test>.json` and a plain list of the bins hit and missed to
`coverage_<test>.txt` in its build folder. `make coverage` merges the files of
the passing runs with `functional_report.py` and prints every bin, hit or
missed, after the line and branch report.

| Cover point | Bins |
| --- | --- |
| `lor.seq.state`, `lor.seq.transition` | Every state, and every transition of the start-up order, the restarts into AGC, the retrains into states 1 to 5 and the low-power round |
| `lor.seq.restart_from` | State before a restart window, AGC to export |
| `lor.pam16.level`, `lor.pam16.lane_x_outer` | Every PAM-16 decision at the PCS port, and +15 and -15 on every lane |
| `lor.pam16.wrap`, `lor.pam16.jump` | A data-mode soft value above and below the modulo range, and consecutive decisions from +15 to -15 and back |
| `lor.clip.pair`, `lor.clip.state` | A word at a rail on every pair and in every state |
| `lor.lpi.state`, `lor.lpi.refresh_end` | `pcs_lpi_i` high in start-up, data, quiet and refresh, and a refresh that ends with the request released or still high |
| `lor.role.role_x_phase` | Both roles in idle, start-up, data and quiet or refresh |
| `lor.realign.direction_x_phase` | Forward and backward realignments in start-up and in data |
| `lor.line.offset`, `lor.line.block_edge_x_phase` | Every line offset, and a block at either edge before and in data |
| `lor.realign.target`, `lor.realign.sequence` | The line offset that each realignment moves to (forward to -1 up to +2, backward to +1 down to -2), and each pair of consecutive realignments (forward or backward after forward or backward) |
| `lor.window.access` | Window writes and reads served in a slot with an update of the tap, writes in a held slot, writes carried past a realignment and accesses inside its qualify block |
| `lor.irq.source` | All ten interrupt sources |
| `lor.align.pair_x_value` | Every alignment on every pair |
| `lor.skew.depth`, `lor.map.*`, `lor.reset.*`, `lor.slicer.*`, `lor.impulse.pair`, `lor.switch.pair` | Deskew depths 0 to 12, pair map and polarity, resets in every state, slicer modes, impulses and data switches per pair |
