# Lorient-EC

Lorient-EC is the receive DSP of a four-pair 2.5GBASE-T PHY, written in
SystemVerilog for one 600 MHz clock with three cycles per 200 Mbaud symbol. It
takes the four ADC words and our own four transmit words at every symbol,
cancels echo and NEXT, equalizes and slices each pair, and hands soft symbols
and decisions to the PCS. One shared partial-update LMS engine adapts every
coefficient, a baud-rate timing loop steers the AFE's sampling phase and a
sequencer walks the start-up order and restarts it when the filters have not
converged. Registers, interrupts and a coefficient window sit on APB4.

```
             +-----------+   est   +-------------------------------+
 TX words -->| lor_afe_if|-------->| lor_ec (4 x 224)               |
             | tx lines  |-------->| lor_next (12 x 48)             |--+
             |           |         +-------------------------------+  |
 ADC ------->| capture   |--adc--> lor_rxfront: junction, gain, AGC, BLW, clip
             |           |                         |
             |           |                      lor_ffe (4 x 16, main tap 4)
             |           |                         |
             | deskew,   |<-- soft, dec ----- lor_slicer (residual, PAM-2 + DFE, PAM-16 modulo)
 PCS <-------| map, pol  |                         | error, qualify
             +-----------+      +------------------+------------------+
                                |                  |                  |
                             lor_lms            lor_ted            lor_mon
                   (128 + 8 lanes, window)  (phase code to AFE)  (MSE, SNR, impulses,
                                |                                  diagnostics)
                             lor_seq (start-up, restart, retrain)    lor_csr (APB4, irq)
```

## Features

- Four echo cancellers of 224 taps (32 head taps at 18 bits, 192 tail taps
  at 12 bits) and twelve NEXT cancellers of 48 taps at 14 bits, on three-way
  time-shared Booth multiply lanes with exact carry-save trees.
- Summing junction at full precision, a 20-bit digital gain after
  cancellation into a 13-bit FFE input with three fraction bits, AGC,
  baseline-wander loop and clip detection with a qualify hold.
- 16-tap FFE per pair with the main tap fixed at tap 4 and the tap before it
  pinned on the timing reference pair, training DFE with look-ahead, PAM-16
  modulo slicer and the rebuild of the channel symbols for the data-mode
  loops.
- One LMS engine with 128 multiply lanes and 8 DFE lanes, every tap updated
  once every four symbols, 8 guard bits per coefficient, leak toward zero,
  canceller steps normalized by the pair's digital gain.
- Timing loop on the reference pair that places the first precursor at a
  programmable fraction of the cursor, with a second-order loop that is held
  until the reference pair trains and steps by half a symbol when it cannot.
- Master role: a slew-limited output follower with deadband, crossing
  hysteresis and an integrator held after acquisition, and glitch-free
  realignment when the phase crosses a symbol boundary. All sixteen
  cancellers shift by one tap with guard copies, adaptation pauses around the
  shift, the FFE closes a skipped symbol behind its main tap, and the output
  side turns a duplicate into a bubble and a lost symbol into an erasure
  placeholder that a second valid pulse drains.
- Start-up sequencer whose phases end on convergence or at their maximum
  duration, a restart from AGC with cleared coefficients when the export check
  fails, quiet and refresh, and a retrain on a persistent MSE alarm.
- Monitor with MSE, SNR in dB, impulse counters and cable diagnostics that
  stream the echo taps of both banks past one comparator.
- DFE taps with two fraction bits below the soft unit, so the exported
  precoder taps do not cost the data-mode SNR a whole-unit floor.
- APB4 registers with nine interrupt sources, a coefficient window that reads
  and writes every tap without tearing it, and a C header (`sw/lor_regs.h`).

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, `lor_full.f` and `lor_reduced.f` file lists, `lor_chk.f` for the bound checkers in `rtl/chk/` |
| `doc/` | `specification.rst`, `interface.rst` (ports and registers), `design_review.rst` |
| `dv/model/` | Bit-exact reference model (`lormodel`), channel and link partner (`lorchan`), double-precision model (`lorfloat`) |
| `dv/tb/`, `dv/tests/` | Top-level cocotb and pyuvm bench and tests |
| `dv/unit/` | Unit benches |
| `dv/targets/` | Link bound, target measurements on the model and the closed-loop link check |
| `dv/mutants/` | Mutant table (deliberate test bugs) and its scripts |
| `dv/coverage/` | Coverage report and exclusions |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis configuration and scripts |
| `scripts/` | Elaboration, formal and coverage runners, and the generator of the SNR log table |
| `sw/` | Register header |

`rtl/lor_mon_log_pkg.sv` is a constant table written by
`scripts/lor_mon_log_gen.py`, and `make lint` checks that the two agree.

## Packages

Every package named in the requirements was served and is used at the pinned
version in `dv/requirements.txt`. `.ci/run` also installs Debian's ccache,
which keeps mutant rebuilds short.

## Running

`.ci/run` is the test command. It installs the pinned packages, checks that
every tool is there and runs, side by side, `make formal`, `make lint elab`,
the test groups of `make test` (the model tests, the unit benches, the 1 m
link check and the reduced top-level tests) and `make mutants`. The tools are Verilator 5.052, slang, Yosys,
SymbiYosys with yices and the Python packages of `dv/requirements.txt`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds and on the checkers, and the generated table check |
| `make elab` | Yosys elaborates both builds and fails on latches, loops and bad drivers |
| `make test` | Model tests, unit benches, the link check and the reduced top-level tests, in parallel groups |
| `make test-full` | Full-size top-level runs and the long start-ups (marked slow) |
| `make targets` | Start-up, SNR and jitter targets on the model |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test (`mutants-unit` and `mutants-top` are subsets) |
| `make coverage` | Line and branch coverage of `rtl/` from the unit benches and reduced top-level tests |
| `make synth` | Full-size synthesis with the OpenROAD flow on ASAP7, area per unit and OpenSTA setup slack at the slow corner |

## CI wall time

`.ci/run` prints the time at which each step ends. The last run, on the RTL
of this landing from a fresh clone with an empty HOME and `CI=true`, passed
every step in 1,660 s (27.7 minutes): lint and elaboration ended at 158 s,
the model tests (298 passed) at 603 s, the mutants at 715 s, the proofs at
1,068 s (readback 1,020 s, deskew 1,065 s, deskew with realignments 139 s, LMS
visit 55 s) and the test groups at 1,660 s, where the longest group (top
level, 18 tests) took 25.0 minutes. An earlier run of this landing, on a
machine shared with a full-size synthesis, took 1,946 s.

## Measured results

Figures were taken on this repository's machine (8 cores, shared with other
builds while they ran), so wall times are upper bounds. The SNR figures are
for channel seed 1 with the default pair spread and the register reset values.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Link budget: SNR the structure can reach at the timing loop's settling phase (`TARGET` 8), worst pair of seeds 1 to 3 | at least 31.1 dB (specification, Link budget) | 47.5, 43.5 and 33.5 dB at 1, 30 and 100 m (47.5, 43.5 and 34.9 dB with a half-symbol skew) | `dv/targets/bound.py --target 8` |
| Data-mode slicer SNR against the double-precision model | within 0.5 dB at 1, 30 and 100 m, both holding data mode | not met: 50.34 against 51.91 dB at 1 m (1.57 dB apart) and 32.78 against 34.19 dB at 30 m (1.41 dB apart), data mode held in both models at both lengths. At 100 m both models lose data mode after the start-up (24.05 and 24.10 dB, the level of a lost partner) | `make targets` (`snr.py --seeds 1`) |
| Start-up to data mode, 100 m, bit-exact model | at most 400,000 symbols with the decisions following the partner | data state at 328,195 symbols with symbol errors of 0.73, 0, 0 and 0.18 % per pair over the first 4,000 data symbols, under the 5 % scoring limit. Data mode is then lost within about 12,000 windows | `dv/targets/phases.py --model fixed --length 100` (the closed loop and scoring of `startup_100m.py`, which itself was not run) |
| Recovered-phase jitter at +/-100 ppm | at most 1/64 UI rms | not measured, because no 100 m run holds data mode | `make targets` (`jitter.py`) |
| Closed-loop link at 1 m, shortened phases, bit-exact model | every pair follows the partner | data from window 97,051, no symbol error in 4,000 per pair, slicer SNR 42.1, 37.2, 37.6 and 36.7 dB | `make test` (`dv/targets/test_link.py`) |
| Bit-exact match, reduced size, top-level tests | every output, every symbol | every reduced top-level test of `make test` passes (26 in the two top-level groups), among them two master-role cases: steady code after acquisition and two forward realignments made with the hold step, bit-exact through both. The five master-role crossing cases that need a working link are marked slow and expected to fail (known issues) | `make test` |
| Bit-exact match, full size, first 30,000 symbols on 100 m and reset to data mode on 10 m | every output, every symbol | passed on the RTL of the previous landing, not re-run on this one | `make test-full` |
| Formal: every LMS tap visited within four symbols | proof | PASS, k-induction at depth 4 | `make formal` (`lms_visit`) |
| Formal: coefficient readback atomicity and write ownership, with realignments | proof | PASS, bounded at depth 15, which does not reach every request-to-slot offset (depth 19 would) | `make formal` (`coef_readback`) |
| Formal: deskew FIFO order and depth | proof | PASS, bounded at 30 cycles, full size, no realignments | `make formal` (`deskew`) |
| Formal: deskew FIFO with placeholders and second reads | proof | PASS, bounded at 18 cycles with the FIFO built for a largest depth of 2 | `make formal` (`deskew_realign`) |
| Mutants | 30 rows, at most 2 waived | 28 of 30 killed, M09 and M23 waived as equivalent (`dv/mutants/waivers.tsv`). M27's line went with the rewrite of the timing loop and M32 was drawn in its place | `make mutants` |
| Coverage of `rtl/` | 90 % of lines and branches | not measured on this landing (last figure from the unit benches: 92.6 % of lines, 84.7 % of branches) | `make coverage` |
| Standard-cell area, full size | at most 0.15 mm2 | not met: 0.1575 mm2 for the RTL at the start of this work (per unit below). After that run the LMS update stage was reworked (plain adds where the slack allows, floor and rounding bit from one shift), which took lor_lms in unit synthesis from 41,807 um2 and -148.4 ps to 36,583 um2 and +221.3 ps (`syn/unit_synth.sh lor_lms`). A second `make synth` on the RTL with the master role was started, but it was stopped unfinished after 1 h 45 min to leave the machine to the CI run | `make synth` |
| Setup slack at 1.667 ns, slow corner, before placement | no negative slack | met on that run: worst +104.7 ps (APB read path from `paddr_i` to `prdata_o`), worst inside a unit `lor_lms` at +157.1 ps. The RTL of this landing has not been timed in `make synth` | `make synth` |

The target runs and the register sets that were tried are described in
`dv/targets/README.rst`.

### Area and timing per unit

`make synth` keeps hierarchy at the unit boundaries (Yosys through the
OpenROAD flow, slow ASAP7 RVT corner, OpenSTA at 1.667 ns, no placement). The
figures are for the RTL at the start of this work, before the master role,
the timing-loop hold and the DFE fraction bits.

| Unit | Area (um2) | Worst slack (ps) |
| --- | --- | --- |
| lor_lms | 52,068 | +157.1 |
| lor_ec | 45,010 | +466.5 |
| lor_next | 31,000 | +469.3 |
| lor_slicer | 9,327 | +355.3 |
| lor_afe_if | 7,179 | +673.7 |
| lor_ffe | 5,858 | +457.2 |
| lor_rxfront | 3,356 | +493.8 |
| lor_mon | 2,035 | +330.4 |
| lor_csr | 1,029 | +563.7 |
| lor_seq | 357 | +407.8 |
| lor_ted | 232 | +593.1 |
| Total | 157,454 (0.1575 mm2) | +104.7 (top-level ports) |

## Known issues

| Issue | Reason |
| --- | --- |
| The data-mode SNR target is missed at every length, the 100 m link is not held and jitter is not measured (figures above) | Two rounds of link work were made: the structural changes of the previous landing (main tap 4, first-precursor detector, step normalization, unbiased gain rounding) and, in this one, the timing-loop hold with its half-symbol step, rounded loop shifts and DFE taps with two fraction bits. The 1 m gap fell from 11.7 to 1.6 dB and 30 m now holds data mode, but the bit-exact model stays 1.4 to 1.6 dB under the double-precision one (its reference pair is about 6 dB under the other pairs at 1 m, not located), and at 100 m both models reach data mode within the start-up budget and then lose it. Seeds 2 and 3 and the half-symbol skew were run only in the bound and in single double-precision runs |
| A pair can stay under the 31.1 dB need at 30 m (30.7 dB bit-exact on pair 3) and a pair other than the reference pair can lock to the worse symbol alignment | Nothing in the structure picks each pair's better alignment (review case R3-2 in `doc/design_review.rst`). Pairs 1 to 3 also lose 4 to 7 dB of training error in the NEXT state in both models, cause not found |
| The hold keeps the timing loop still while the reference pair trains | With the partner at +/-100 ppm the phase then slides by about 0.1 UI per 1,000 windows, so the jitter target needs a hold that tracks frequency |
| The MSE thresholds of the convergence-driven phases and of the export check reset to 0 | No threshold set has been tuned while the 100 m link does not hold, so the phases run on their timers |
| No top-level test has taken the loop across a symbol boundary yet | Five of the six master-role cases (`test_master`) steer the loop with far-end phase steps, which needs a working link, and their short start-ups do not give one. They are marked slow and expected to fail until they are rebuilt on a full start-up. The realignment rules are covered by the unit benches of the cancellers, LMS, slicer, FFE, output side and timing loop, by the model tests and by the deskew proof. `dv/targets/master_100m.py` ran on the model before the last loop changes and the link was not held across the step |
| The slow test `test_link_after_full_startup[pair_skew_link]` fails | Seen once after 1,035 s, stopped before its reason was printed. The other slow cases were not run on this landing |
| The full-size bit-exact runs were not re-run on this landing | They passed on the previous landing's RTL. The master role, the hold and the DFE fraction bits change lor_ted, the cancellers, the slicer, the LMS engine and the output side |
| Standard-cell area is over 0.15 mm2 | `make synth` gave 0.1575 mm2 on the RTL at the start of this work, most of the growth being lor_lms (39,399 um2 two landings ago, 52,068 now) with the coefficient window, step normalization and prefix adders. The LMS update rework saves about 5,200 um2 in unit synthesis. The canceller shift muxes, the master-role logic and the wider DFE taps add area, and `make synth` has not been run to the end on the current RTL, so its total is not known |
| The readback proof is bounded at depth 15 and the deskew proof with realignments is built for a largest depth of 2 | Depth 19 and the full-size FIFO do not finish in CI time |
| CI is close to its half-hour aim | The last run took 27.7 minutes and one on a loaded machine 32.4 minutes, most of it in the two top-level groups. A machine with two cores has not been tried |
| The full-size runs and the target measurements are not in CI | Each takes 10 minutes or more, so they run with `make test-full` and `make targets`. CI runs the 1 m closed-loop link check |
| Coverage is not in CI and was not measured on this landing | Its coverage build of the reduced top level compiled for over half an hour. The unit benches gave 92.6 % of lines and 84.7 % of branches on the previous landing |
| The full-size deskew proof without realignments is slow | It took 20 minutes on the loaded machine |
| `make pnr` not run | The release flow is not reached yet |
| The new counters saturate at 65535 without a test that drives them there | RESTARTS counts start-up restarts and retrains |
| No long data-mode run checks that the phase and FFE taps stay bounded (DR-5) | Not written yet |
