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
| Window access before the first strobe | `DP_READY` is not predicted there, so a read is unchecked and a write must end with PSLVERR |

## Channel options

The closed-loop tests build their channel from `lorchan` with a few options on
top of the Category 5e link. `pair_delay` delays the far-end signal of each
pair by a number of symbols, `reflections` places connectors at given
distances, `quiet()` silences the partner and lets our echo drift over a span
of words, and `partner.force_levels()` picks the partner's PAM-16 levels.
`master=True` puts us in the master role, where the phase code places every
word against our own transmit grid and moves echo and NEXT with it, and
`far_step()` jumps the partner's phase by a fraction of a symbol at a given
word. `dv/tests/test_channel_options.py` checks each option against a direct
computation on the plant.

## Tests

| Test | Size | Content | Wall time |
| --- | --- | --- | --- |
| `test_scoreboard_self_check` | reduced | Word 45 is changed for the model only, the mismatch must show in window 60 | 1 s |
| `test_registers` | reduced | Reset values, RW fields with strobes, walking ones, W1C, PSLVERR, interrupts, reset with first-cycle accesses | 10 to 30 s |
| `test_resets` | reduced | Hardware and soft resets in mid-traffic and in every state, first-cycle accesses, word 0 after every reset | 15 to 45 s |
| `test_random_closed_loop[1-4]` | reduced | 4,000 windows on a 1 to 10 m channel with random skew, map, polarity, clip bursts, impulses and low-power requests | 50 to 150 s |
| `test_pair_skew_startup` | reduced | Pair 1 two and a half symbols behind the reference pair, pairs 2 and 3 by a half and one and a half, deskewed by `SKEW`. Short start-up and 1,200 data windows in data mode on every pair | 92 s |
| `test_quiet_after_drift` | reduced | Quiet with a silent partner while our echo drifts by 3 %, then refresh with the MSE alarm armed at four times the settled MSE. No retrain, restart or alarm | 96 s |
| `test_modulo_wrap` | reduced | 400 partner symbols of +15 and -15 in data mode, soft values beyond the modulo boundary on every pair | 80 s |
| `test_link_after_full_startup[...]` (slow) | reduced | The three cases above on 1 m after a start-up of about 72,000 windows, where 99 % of the data decisions (and of the +15 and -15 symbols) must match the partner, every lane must carry the same partner symbol, and the drift must raise the MSE by half and the cancellers bring it back | not run |
| `test_master[cross_both_ways]` | reduced | Master role on 1 m. Far-end phase steps of at most 0.2 UI drive the loop across the boundary forward and then straight back in data mode. One read lost per forward and one second read and one placeholder per pair per backward realignment, and the second one restores | not measured |
| `test_master[two_backward]` | reduced | Two backward crossings in a row, the second without restore | not measured |
| `test_master[frozen_round_trip]` | reduced | Every group stopped by a start state of 15 (FREEZE would hold the crossings too), all coefficients read through the window. A forward crossing moves each echo and NEXT tap to its neighbour (FFE and DFE unchanged) and the crossing straight back returns every coefficient | not measured |
| `test_master[skewed_swap]` | reduced | One pair 12 symbols ahead of the others (`SKEW` 12 on it, 0 on the rest), `PAIR_MAP` changed in export and again while a backward realignment is on its way out. Each pair's placeholder leaves exactly its depth in symbols after an unskewed pair's | not measured |
| `test_master[steady_code]` | reduced | Reset slew limit and deadband in data mode. Once `PHASE_ACQUIRED` sets, no reversal of the code in 3,000 windows | not measured |
| `test_master[path_length]` | reduced | A backward then a forward realignment. The outputs return to one read per window and index `n` leaves in window `n + 11 + d_p` | not measured |
| `test_startup_restart` | reduced | A failed export check restarts from AGC. `RESTARTS`, the RESTART interrupt, PGA, phase and gain reset values and sampled taps of every block read 0 after the clear round | 56 s |
| `test_interrupts` | reduced | Every `IRQ_STATUS` source raised and cleared, and a CLIP event in the cycle of its W1C | 12 s |
| `test_coefficient_window` | reduced | Writes meeting updates, in a clip freeze, to a frozen group and in quiet, refused taps, addresses outside the blocks, every tap read, access phases within 17 and 18 cycles | 57 s |
| `test_clip_freeze` | reduced | A clip burst in round phase 2 on pair 1 in the DFE phase. No tap of the pair moves while it is frozen and every tap moves in the round after | 28 s |
| `test_diag_reflections` | reduced | Connectors at 2.5 m (head bank) and 7 m (tail bank), two searches after 5,000 echo windows checked against the channel's placed reflections | 66 s |
| `test_diag_reflections_full` (slow) | full | The same with connectors at 10 m and 60 m of a 100 m link | not run |
| `test_full_100m_30k` (slow) | full | The first 30,000 windows on the 100 m channel | 7 to 17 min |
| `test_full_10m_startup` (slow) | full | Reset to data mode on the 10 m channel with short phases | about 6 min |

Wall times exclude the Verilator build, which takes several minutes per size.
Each run writes its coverage to `coverage_<test>.json` in its build folder and
appends its wall time to `top_wall_times.txt` in the build root.
