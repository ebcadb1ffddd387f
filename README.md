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
  In data mode the detector takes the slicer's unreduced decision, so a
  feedback filter that is not minimum phase cannot derail it.
- Master role: a slew-limited output follower with deadband, crossing
  hysteresis and an integrator held after acquisition, and glitch-free
  realignment when the phase crosses a symbol boundary. All sixteen
  cancellers shift by one tap with guard copies that a crossing straight back
  restores (within 1,023 enabled windows), adaptation pauses around the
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
every step in 2,476 s (41.3 minutes) while a full-size synthesis
shared the machine: lint and elaboration ended at 415 s, the model tests (301
passed) at 870 s, the proofs at 961 s (readback 620 s, deskew 953 s, deskew
with realignments 156 s, LMS visit 110 s), the mutants at 1,004 s and the
test groups at 2,476 s. The two top-level groups took 29.4 and 34.3 minutes, against 25.0 minutes for the longer one on an unshared machine before. The run used 10,330 s of processor
time, so a machine with two cores needs at least 86 minutes. CI has not
been run on such a machine. The run before this landing, on an unshared
machine, took 1,660 s.

## Measured results

Figures were taken on this repository's machine (8 cores, shared with other
builds while they ran), so wall times are upper bounds. The SNR figures are
for channel seed 1 with the default pair spread and the register reset values.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Link budget: SNR the structure can reach at the timing loop's settling phase (`TARGET` 8), worst pair of seeds 1 to 3 | at least 31.1 dB (specification, Link budget) | 47.5, 43.5 and 33.5 dB at 1, 30 and 100 m (47.5, 43.5 and 34.9 dB with a half-symbol skew) | `dv/targets/bound.py --target 8` |
| Data-mode slicer SNR against the double-precision model | within 0.5 dB at 1, 30 and 100 m, both holding data mode | not met: 48.12 against 51.96 dB at 1 m (3.84 dB apart, pairs 1 to 3 about 49 against 57 dB), 34.85 against 35.76 dB at 30 m (0.90 dB apart) and 30.97 against 31.77 dB at 100 m (0.80 dB apart). Data mode is held in both models at every length. At 100 m pairs 0 and 3 are under the 31.1 dB need (29.28 and 29.59 dB bit-exact) | `make targets` (`snr.py --seeds 1`) |
| Start-up to data mode, 100 m, bit-exact model | at most 400,000 symbols with the decisions following the partner | PASS: data state at 328,195 symbols, symbol errors 0.40, 0, 0 and 0.20 % per pair over the first 4,000 data symbols, and data mode then held | `make targets` (`startup_100m.py`) |
| Recovered-phase jitter at +/-100 ppm, 100 m | at most 1/64 UI rms | not met: the link is lost at both offsets (symbol errors up to 92 and 93 %), so the 0.0013 and 0.0104 UI rms over 40,000 windows describe a lost link | `make targets` (`jitter.py`) |
| Long data-mode run, 30 m, bit-exact model | phase, integrator, gains and FFE taps bounded, link held | PASS: 200,001 data windows, every figure under half of its limit (largest FFE register 287,902 of 2,097,152), symbol errors 0, 0, 0 and 0.00004 % | `dv/targets/long_run.py` |
| Master role, far-end step across the symbol boundary in data mode | link held, SNR dip and recovery reported | not met: at 100 m pair 3 is lost before the step and every pair after a +0.31 UI step. At 30 m a +0.417 UI step costs 11 to 13 dB and the link does not recover | `dv/targets/master_100m.py` (`--length 30`) |
| Closed-loop link at 1 m, shortened phases, bit-exact model | every pair follows the partner | PASS, every pair under 5 % symbol errors and above 30 dB | `make test` (`dv/targets/test_link.py`) |
| Bit-exact match, reduced size, top-level tests | every output, every symbol | every reduced top-level test of `make test` passes (28 in the two top-level groups), among them the master-role cases steady code and two forward realignments with the hold step, the shortest start-up and restarts inside a clear round. The slow case `working_link` brings up a master-role link on 1 m and follows a far-end step (1,136 s). The five crossing cases stay marked slow and expected to fail (known issues) | `make test`, `make test-full` |
| Bit-exact match, full size, first 30,000 symbols on 100 m and reset to data mode on 10 m | every output, every symbol | not re-run on this landing, whose area rework changed the lanes of the cancellers, LMS engine, FFE and slicer | `make test-full` |
| Formal: every LMS tap visited within four symbols | proof | PASS, k-induction at depth 4 | `make formal` (`lms_visit`) |
| Formal: coefficient readback atomicity and write ownership, with realignments | proof | PASS, bounded at depth 15, which does not reach every request-to-slot offset (depth 19 would) | `make formal` (`coef_readback`) |
| Formal: deskew FIFO order and depth | proof | PASS, bounded at 30 cycles, full size, no realignments | `make formal` (`deskew`) |
| Formal: deskew FIFO with placeholders and second reads | proof | PASS, bounded at 18 cycles with the FIFO built for a largest depth of 2 | `make formal` (`deskew_realign`) |
| Mutants | 30 rows, at most 2 waived | 28 of 30 killed, M09 and M23 waived as equivalent (`dv/mutants/waivers.tsv`) | `make mutants` |
| Coverage of `rtl/` | 90 % of lines and branches | 99.5 % of lines (1,837 of 1,847) and 99.0 % of branches (759 of 767) after the exclusions of `dv/coverage/exclusions.tsv` (86.2 % and 78.5 % before them), from 43 of the 45 runs of the four test groups. The run was made before the restore timer went into `lor_ted`, and its two failed runs (a dropped test entry and a model fault, both since fixed) are not counted | `make coverage` |
| Standard-cell area, full size | at most 0.15 mm2 | not met. `make synth` on the RTL this landing started from gave 0.1604 mm2 (per unit below), where the canceller shift and guard copies of the master role had added about 9,000 um2 to lor_ec and lor_next. The rework of this landing then took out, in unit synthesis (`syn/unit_synth.sh`), 6,107 um2 of lor_lms, 2,024 um2 of lor_ec and lor_next together and 707 um2 of lor_slicer, lor_ffe and lor_mon, while the data-mode detector added 296 um2 to lor_ted, which puts this landing near 0.152 mm2. That is an estimate: a `make synth` of this landing's RTL (before the restore timer) was started and had not finished when the landing closed | `make synth` |
| Setup slack at 1.667 ns, slow corner, before placement | no negative slack | met on the `make synth` run above: worst +43.2 ps (APB read path from `paddr_i` to `prdata_o`), worst inside a unit `lor_lms` at +161.1 ps. After the rework, unit synthesis gives lor_ec +235.7, lor_next +370.2, lor_slicer +380.1 and lor_ted +232.9 ps. The timing run of the reworked lor_lms did not finish, so its slack is not known | `make synth` |

The target runs, the 100 m error budget and the register sets that were tried
are described in `dv/targets/README.rst`.

### Area and timing per unit

`make synth` keeps hierarchy at the unit boundaries (Yosys through the
OpenROAD flow, slow ASAP7 RVT corner, OpenSTA at 1.667 ns, no placement). The
figures are for the RTL that this landing started from, with the master role,
the timing-loop hold and the DFE fraction bits, before the area rework.

| Unit | Area (um2) | Worst slack (ps) |
| --- | --- | --- |
| lor_ec | 50,394 | +475.4 |
| lor_lms | 44,351 | +161.1 |
| lor_next | 34,644 | +506.2 |
| lor_slicer | 10,457 | +332.5 |
| lor_afe_if | 7,268 | +559.4 |
| lor_ffe | 5,944 | +404.7 |
| lor_rxfront | 3,363 | +572.5 |
| lor_mon | 2,049 | +325.6 |
| lor_csr | 1,050 | +498.6 |
| lor_ted | 505 | +627.9 |
| lor_seq | 364 | +417.2 |
| Total | 160,391 (0.1604 mm2) | +43.2 (top-level ports) |

## Known issues

| Issue | Reason |
| --- | --- |
| The data-mode SNR target is missed at every length and jitter is not met (figures above) | Three rounds of link work were made. The last one found why 100 m lost data mode (the rebuilt symbol behind a feedback filter that is not minimum phase, design review L-1) and now holds it, with the two models 0.8 dB apart at 100 m and 0.9 dB at 30 m. At 1 m the bit-exact model moved from 1.6 to 3.8 dB under the double-precision one with the new data-mode detector (pairs 1 to 3 at about 49 dB), not located. The 100 m error budget in `dv/targets/README.rst` puts most of the error in equalizer bias (FFE and DFE 2.4 to 4.0 dB above their least-squares solution) and echo beyond the 224 taps |
| At 100 m pairs 0 and 3 stay under the 31.1 dB need, and pairs sampled half a symbol off the reference pair fail | Nothing in the structure picks each pair's better symbol alignment (review case R3-2). The slow test `test_link_after_full_startup[pair_skew_link]` fails for this reason: design and model agree in all 73,260 windows, but pairs 1 to 3 (2.5, 0.5 and 1.5 symbols of skew) reach only 24 dB and 52 to 55 % right decisions on 1 m |
| The link is lost at +/-100 ppm | The hold keeps the timing loop still while the reference pair trains, so the phase slides with the partner's offset. `jitter.py` loses the link at both offsets |
| The MSE thresholds of the convergence-driven phases and of the export check reset to 0 | No threshold set has been tuned, so the phases run on their timers |
| No top-level test has taken the loop across a symbol boundary in data mode, or backward | Five of the master-role cases (`test_master`) steer the loop with far-end steps and stay marked slow and expected to fail. The slow case `working_link` gives them a working link on 1 m in about 22,000 windows, but there the loop does not follow a far-end step of a fifth of a symbol, and a forward crossing in the model restored stale guards and lost the link, which the restore timer (design review L-2) fixes in the model with a slow far-end ramp. The cases have not been rebuilt on those settings. The realignment rules are covered by the unit benches of the cancellers, LMS, slicer, FFE, output side and timing loop, by the model tests and by the deskew proof |
| The master role does not hold the link through a far-end step at 30 or 100 m | See the master-role row above. The step is larger than the loop follows, and at 100 m pair 3 is lost before the step |
| The full-size top-level runs were not re-run on this landing | The full-size top-level build did not finish on the loaded machine. The full-size unit benches of the echo and NEXT cancellers and of the LMS engine pass on the reworked lanes (`make test-full`, 4 tests, 819 s), every reduced top-level test passes, and the new LMS multiplier was compared with a*b for every 14 x 13 bit operand pair |
| Standard-cell area is over 0.15 mm2 | Two rounds of area work were made: the LMS update stage in the previous landing and, in this one, the lanes of the LMS engine, cancellers, FFE and slicer. `make synth` measured 0.1604 mm2 on the RTL before this round, and unit synthesis puts the RTL of this landing near 0.152 mm2, still over. The largest growth is the realignment shift of every canceller tap (about 9,000 um2). Shifting the transmit-line read position instead of the coefficients would take most of it back, but changes the canceller structure and its review |
| The readback proof is bounded at depth 15 and the deskew proof with realignments is built for a largest depth of 2 | Depth 19 and the full-size FIFO do not finish in CI time |
| CI is over its half-hour aim on a shared machine, and coverage is not in CI | The last run took 41.3 minutes on a machine shared with a synthesis run, and the one before it 27.7 minutes on an unshared machine. The two top-level groups take most of it. Running the test groups with coverage builds instead of plain ones would cost about the same, but the coverage build of the reduced top level took 17 to 25 minutes on the loaded machine, so it was not put into CI untried. A machine with two cores has not been tried |
| Some saturating counters are not driven to their limit | The clip counters reach 65,535 in the slow test `counter_saturation`. RESTARTS would need 786,000 windows, and the sequencer's window and alarm counters, the timing hold counter and the AGC code at its limits are not reached by any test (the coverage misses) |
| The LMS data registers load in every cycle, also while groups are frozen | They lost their enable to save area. The requirements give no power figure to check this against |
| `lor_ffe_booth` repeats the compressor chain of `lor_booth_mul` | The FFE and rebuild lanes need the product with its sign bias left in, which `lor_booth_mul` does not offer. One multiplier with a bias option would serve both |
| `make pnr` not run | The release flow is not reached yet |
