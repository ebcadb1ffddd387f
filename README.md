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
  programmable fraction of the cursor, with a second-order loop (slave role).
- Start-up sequencer whose phases end on convergence or at their maximum
  duration, a restart from AGC with cleared coefficients when the export check
  fails, quiet and refresh, and a retrain on a persistent MSE alarm.
- Monitor with MSE, SNR in dB, impulse counters and cable diagnostics that
  stream the echo taps of both banks past one comparator.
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

`.ci/run` prints the time at which each step ends. The last run from a fresh
clone with an empty HOME and `CI=true` shared this machine with two full-size
builds and long model runs. It still ran coverage builds in place of the plain
test step: lint and elaboration ended at 144 s, the model tests (240 passed)
at 527 s, the mutants at 765 s and the proofs at 1,079 s (readback 1,075 s,
deskew 783 s, LMS visit 62 s). The coverage step had passed its unit-bench
groups at 1,722 s, but the coverage build of the reduced top level was still
compiling one generated file after 31 minutes, so the run was stopped and
coverage left CI. The plain test step that replaces it has not been timed
inside a whole CI run (see the known issues).

## Measured results

Figures were taken on this repository's machine (8 cores, shared with other
builds while they ran), so wall times are upper bounds.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Link budget: SNR the structure can reach, worst pair of seeds 1 to 3 | at least 31.1 dB (specification, Link budget) | 53.3, 44.8 and 35.6 dB at 1, 30 and 100 m (47.3, 46.0 and 35.5 dB with a half-symbol skew) | `dv/targets/bound.py` |
| Data-mode slicer SNR against the double-precision model, seed 1 | within 0.5 dB at 1, 30 and 100 m | not met: 42.2 against 53.9 dB at 1 m with data mode held, data mode lost in both models at 30 and 100 m | `make targets` (`snr.py`) |
| Start-up to data mode, 100 m, bit-exact model | at most 400,000 symbols | not met: data state at 328,195 symbols, but the decisions do not follow the partner | `make targets` (`snr.py`, `startup_100m.py`) |
| Recovered-phase jitter at +/-100 ppm | at most 1/64 UI rms | not measured, because no 100 m start-up holds data mode | `make targets` (`jitter.py`) |
| Closed-loop link at 1 m, shortened phases, bit-exact model | every pair follows the partner | no symbol error in 4,000 per pair, slicer SNR 35.9 to 37.2 dB | `make test` (`dv/targets/test_link.py`) |
| Bit-exact match, full size, first 30,000 symbols on 100 m | every output, every symbol | passed on the landed RTL, no mismatch (40 minutes with its build, on a loaded machine) | `make test-full` (`test_full_100m_30k`) |
| Bit-exact match, full size, reset to data mode on 10 m | every output, every symbol | passed on the landed RTL, no mismatch from reset to data mode (34 minutes with its build, on a loaded machine) | `make test-full` (`test_full_10m_startup`) |
| Bit-exact match, reduced size, top-level tests | every output, every symbol | every reduced top-level test passes on the landed RTL: 4 random closed-loop seeds, self-check, registers, resets, half-symbol skew, quiet after echo drift, modulo wrap, restart, interrupts, coefficient window, clip freeze, diagnostics, and the channel option tests (20 in all, 6.7 and 10.9 minutes for the two groups side by side) | `make test` |
| Formal: every LMS tap visited within four symbols | proof | PASS, k-induction at depth 4, 47 s | `make formal` (`lms_visit`) |
| Formal: coefficient readback atomicity and write ownership | proof | PASS, bounded at depth 15 (about 10.5 min), which does not reach every request-to-slot offset (depth 19 would) | `make formal` (`coef_readback`) |
| Formal: deskew FIFO order and depth | proof | PASS, bounded at 30 cycles | `make formal` (`deskew`) |
| Mutants | 30 rows, at most 2 waived | 28 of 30 killed, M09 and M23 waived as equivalent (`dv/mutants/waivers.tsv`) | `make mutants` |
| Coverage of `rtl/` | 90 % of lines and branches | not met from the unit benches alone: 92.6 % of lines and 84.7 % of branches, most of the missed branches being the arms of the generated SNR log table. The top-level runs were not included (known issues) | `make coverage` |
| Standard-cell area, full size | at most 0.15 mm2 | 0.1426 mm2 for the RTL at the start of this work (per unit below), not yet re-run on the current RTL | `make synth` |
| Setup slack at 1.667 ns, slow corner, before placement | no negative slack | not met on that run: -11.38 ns in `lor_csr`, caused by the unbuffered datapath reset used as data there (since replaced by a reset-done flag, not re-run). Every other unit met timing, worst `lor_lms` at +113 ps | `make synth` |

The target runs and the register sets that were tried are described in
`dv/targets/README.rst`.

### Area and timing per unit

`make synth` keeps hierarchy at the unit boundaries (Yosys through the
OpenROAD flow, slow ASAP7 RVT corner, OpenSTA at 1.667 ns, no placement). The
figures below are for the RTL before the changes of this landing, with the
current flow configuration. Units that changed were then synthesized alone
with `syn/unit_synth.sh UNIT`, and those figures are given beside them.

| Unit | Area in `make synth` (um2) | Worst slack in `make synth` (ps) | Current RTL, `syn/unit_synth.sh` |
| --- | --- | --- | --- |
| lor_ec | 45,103 | +478.7 | not re-run |
| lor_lms | 39,399 | +113.0 | 41,795 um2, -144.4 ps |
| lor_next | 31,064 | +493.9 | not re-run |
| lor_slicer | 9,390 | +367.4 | not re-run |
| lor_afe_if | 7,031 | +796.4 | 6,808 um2, +38.2 ps |
| lor_ffe | 4,886 | +597.7 | not re-run (13-bit input) |
| lor_rxfront | 3,117 | +543.6 | not re-run (20-bit gain) |
| lor_mon | 1,313 | +662.0 | 1,770 um2, +275.0 ps |
| lor_ted | 679 | +635.5 | 188 um2, +297.6 ps |
| lor_csr | 557 | -11,381 | not re-run |
| lor_seq | 79 | +801.8 | 265 um2, +318.6 ps |
| Total | 142,621 (0.1426 mm2) | | |

The unit synthesis script maps with ABC for delay and buffers its own nets,
while the flow's synthesis leaves fanout to placement, so the two columns of
slack are not comparable.

## Known issues

| Issue | Reason |
| --- | --- |
| The SNR, 100 m start-up and jitter targets are missed (figures above) | After the structural changes of this landing (main tap 4, first-precursor timing criterion, step normalization, unbiased gain rounding, finer tail and FFE input formats) both models still lose data mode at 30 and 100 m, and the bit-exact model is 11.7 dB short of the double-precision one at 1 m. Several register sets and two loop-gain variants were tried at 100 m (`dv/targets/README.rst`). The DFE and precoder tap LSB explains about 4 dB of the 1 m gap, and the stage-by-stage comparison of the two models that should locate the rest has not been done. At 30 m the first fault is the timing loop, which starts in the FFE state while the PAM-2 decisions are still wrong and then slips through the symbol. Starting it in the NEXT state gives the double-precision model data mode at 30 m (pooled 32.1 dB, one pair at 28.7 dB), but the bit-exact model still loses it and the 1 m link check then fails, so the reset values were kept |
| The MSE thresholds of the convergence-driven phases and of the export check reset to 0 | The phases therefore run on their timers and the export check passes, because no threshold set has been tuned while the 30 and 100 m links do not converge |
| A pair other than the reference pair can lock to the neighbouring symbol alignment | Seen with a half-symbol skew in the top-level start-up and in the bound at 30 m (24 dB against 46 dB on the neighbour). Nothing in the structure selects the better alignment |
| Master role not built: slew limit, deadband, integrator hold, canceller realignment with guard copies, forward and backward wraps with erasures and the second valid pulse | They are to be built on the new timing criterion. The phase loop runs the slave-role way in both roles, `pcs_rx_erasure_o` is always 0, `STATUS.PHASE_ACQUIRED` reads 0 and the `TED_CTRL.SLEW`, `TED_CTRL.DEADBAND` and `TED_ACQUIRE` fields have no effect |
| lor_lms misses 600 MHz by 144.4 ps in unit synthesis | Two attempts: per-lane control registers (from -14.7 ns to -327 ps) and prefix adders in the update stages (to -144.4 ps). The remaining paths start at control flops with about 135 loads each |
| Whole-design synthesis has not been re-run on the current RTL | It takes about two hours on a shared machine. The unit syntheses show lor_lms 9,185 um2 larger with the coefficient window and prefix adders, and the FFE and junction grew with the wider formats, so the current total may exceed 0.15 mm2 |
| The readback proof is bounded at depth 15 | Depth 19 covers every request-to-slot offset but takes too long for CI, and the unbounded proofs (k-induction at depth 24, abc pdr) did not close |
| The full-size top-level runs and the long start-ups are not in CI | Each takes 10 to 20 minutes plus a full-size build, so they run with `make test-full`. The three long start-up cases (`test_link_after_full_startup`) and `test_diag_reflections_full` have not been run yet |
| The target measurements are not in CI | Each takes 10 minutes or more and they fail today. CI runs the 1 m closed-loop link check instead |
| Coverage is not in CI and misses its target on the unit benches | `make coverage` gives 92.6 % of lines and 84.7 % of branches from the unit benches. Its coverage build of the reduced top level compiles one generated file for over half an hour, so the top-level runs were never merged in |
| CI time is not known to be inside 30 minutes | The last whole run was made with coverage builds on a loaded machine (above) |
| `make pnr` not run | The release flow is not reached yet |
| The new counters saturate at 65535 without a test that drives them there | RESTARTS counts start-up restarts and retrains |
| The architecture changes of this landing have had no independent review yet | Cases found while building them are in `doc/design_review.rst` (L-1 to L-5) |
| No long data-mode run checks that the phase and FFE taps stay bounded (DR-5) | Not written yet |
