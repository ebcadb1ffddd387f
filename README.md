# Lorient-EC

Lorient-EC is the receive DSP of a four-pair 2.5GBASE-T copper PHY, written in
SystemVerilog for one 600 MHz clock with three cycles per 200 Mbaud symbol. It
takes the four ADC words and our own four transmit words at every symbol,
cancels echo and NEXT, equalizes and slices each pair, and hands soft symbols
and decisions to the PCS. One shared partial-update LMS engine adapts every
coefficient, a Mueller-Muller loop steers the AFE's sampling phase and a
sequencer walks the start-up order. Registers sit on APB4.

```
             +-----------+   est   +-------------------------------+
 TX words -->| lor_afe_if|-------->| lor_ec (4 x 224)               |
             | tx lines  |-------->| lor_next (12 x 48)             |--+
             |           |         +-------------------------------+  |
 ADC ------->| capture   |--adc--> lor_rxfront: junction, gain, AGC, BLW, clip
             |           |                         |
             |           |                      lor_ffe (4 x 16)
             |           |                         |
             | deskew,   |<-- soft, dec ----- lor_slicer (residual, PAM-2 + DFE, PAM-16 modulo)
 PCS <-------| map, pol  |                         | error, qualify
             +-----------+      +------------------+------------------+
                                |                  |                  |
                             lor_lms            lor_ted            lor_mon
                         (128 + 8 lanes)   (phase code to AFE)    (MSE, impulses)
                                |
                             lor_seq (start-up order)      lor_csr (APB4, irq)
```

## Features

- Four echo cancellers of 224 taps (32 head taps at 18 bits, 192 tail taps
  at 12 bits) and twelve NEXT cancellers of 48 taps at 14 bits, on three-way
  time-shared Booth multiply lanes with exact carry-save trees.
- Summing junction at full precision, digital gain after cancellation, AGC,
  baseline-wander loop and clip detection with a qualify hold.
- 16-tap FFE per pair with a fixed main tap and the first precursor pinned on
  the timing reference pair, training DFE with look-ahead, PAM-16 modulo slicer
  and the rebuild of the channel symbols for the data-mode loops.
- One LMS engine with 128 multiply lanes and 8 DFE lanes, every tap updated
  once every four symbols, 8 guard bits per coefficient, leak toward zero.
- Mueller-Muller timing loop on the reference pair (slave role), start-up
  sequencer with quiet and refresh, MSE monitor, APB4 registers with
  interrupts and a C header (`sw/lor_regs.h`).

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, `lor_full.f` and `lor_reduced.f` file lists, `lor_chk.f` for the bound checkers in `rtl/chk/` |
| `doc/` | `specification.rst`, `interface.rst` (ports and registers), `design_review.rst` |
| `dv/model/` | Bit-exact reference model (`lormodel`), channel and link partner (`lorchan`), double-precision model (`lorfloat`) |
| `dv/tb/`, `dv/tests/` | Top-level cocotb and pyuvm bench and tests |
| `dv/unit/` | Unit benches |
| `dv/targets/` | Target measurements on the model |
| `dv/mutants/` | Mutant table and its scripts |
| `formal/` | SymbiYosys proofs |
| `syn/` | Synthesis configuration and scripts |
| `sw/` | Register header |

## Packages

Every package named in the requirements was served and is used at the pinned
version in `dv/requirements.txt`. `.ci/run` also installs Debian's ccache,
which keeps mutant rebuilds short.

## Running

The test command is `make test`, which CI runs through `.ci/run` together with
`make lint`, `make elab`, `make mutants`, `make mutants-top` and
`make formal`. It needs Verilator
5.052, slang, Yosys, SymbiYosys and the Python packages pinned in
`dv/requirements.txt`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds and on the checkers |
| `make elab` | Yosys elaborates both builds and fails on latches, loops and bad drivers |
| `make test` | Unit benches, model tests and reduced-size top-level tests |
| `make test-full` | Full-size top-level runs (30,000 symbols on 100 m, 10 m start-up) |
| `make targets` | Start-up, SNR and jitter targets on the model |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Deliberate test bugs from `dv/mutants/mutants.tsv` that unit benches catch, each run on a copy against its test |
| `make mutants-top` | The rows that only the top-level tests catch |
| `make coverage` | Line and branch coverage of `rtl/` from the unit benches and reduced top-level tests |
| `make synth` | Full-size synthesis with the OpenROAD flow on ASAP7, area per unit |

## CI wall time

`.ci/run` prints the time at which each step ends. The last full run on this
machine, with a synthesis job sharing it, gave lint at 128 s, elab at 274 s,
the tests at 1,049 s (170 pytest entries), the unit-bench mutants at 1,416 s
and the top-level mutant rows at 2,457 s, with both proofs done by then (LMS
visit 614 s, deskew 360 s). The whole run took 41 minutes (see the known
issues).

## Measured results

Figures were taken on this repository's machine (8 cores, shared with other
builds while they ran), so wall times are upper bounds.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Bit-exact match, full size, first 30,000 symbols on 100 m | every output, every symbol | 30,948 windows, no mismatch | `make test-full` (`test_full_100m_30k`) |
| Bit-exact match, full size, reset to data mode on 10 m | every output, every symbol | data mode from window 18,035, 20,040 windows, no mismatch | `make test-full` (`test_full_10m_startup`) |
| Bit-exact match, reduced size, random closed loop | every output, every symbol | 4 seeds of about 4,000 windows each, no mismatch | `make test` |
| Start-up to data mode, 100 m, bit-exact model | at most 400,000 symbols | data state at 328,195 symbols with the reset values, but the link does not work (symbol errors 0.91 to 0.93) | `make targets` (`startup_100m.py`) |
| Data-mode slicer SNR against the double-precision model | within 0.5 dB at 1, 30 and 100 m | not met: at 1 m 36.7 dB against 54.9 dB with `GAIN_SHIFT` 10, and data mode lost at 30 and 100 m | `make targets` (`snr.py`) |
| Recovered-phase jitter at +/-100 ppm | at most 1/64 UI rms | not met: 0.070 and 0.124 UI rms, data mode lost | `make targets` (`jitter.py`) |
| Formal: every LMS tap visited within four symbols, reduced size | proof | PASS, k-induction at depth 16, 13.6 min | `make formal` |
| Formal: deskew FIFO order and depth | proof | PASS, bounded at 30 cycles, 8.5 min | `make formal` |
| Mutants caught by unit benches | 30 rows, at most 2 waived | 22 of 22 killed | `make mutants` |
| Mutants caught by the top-level tests | as above | 6 of 8 killed, M09 and M23 waived as equivalent (`dv/mutants/waivers.tsv`) | `make mutants-top` |

The target runs are described in `dv/targets/README.rst`, with the register
sets that were tried.

### Area and timing per unit

Each unit was synthesized alone at full size with `syn/unit_synth.sh UNIT`
(Yosys with ABC on the slow ASAP7 RVT corner, timed by OpenSTA at 1.667 ns,
no placement or wires, register outputs not buffered). The sum is a guide to
the area target, which `make synth` measures on the whole design.

| Unit | Area (um2) | Sequential (um2) | Worst slack (ps) |
| --- | --- | --- | --- |
| lor_ec | 40,551 | 11,896 | +348.7 |
| lor_next | 28,246 | | +404.3 |
| lor_lms | 32,610 | 7,958 | -327.3 |
| lor_slicer | 8,265 | 2,298 | +307.2 |
| lor_afe_if | 7,148 | | fails only on unbuffered fanout of the strobe enable |
| lor_ffe | 4,236 | 1,342 | +379.1 |
| lor_rxfront | 2,772 | | +264 |
| lor_mon | 1,133 | 320 | +441.4 |
| lor_ted | 531 | 143 | +202.9 |
| lor_csr | 511 | 270 | +940.2 |
| lor_seq | 49 | 9 | +594.2 |
| Sum | 126,052 (0.126 mm2) | | |

The lor_ec average is 135 um2 per multiply lane, with its share of the tree
and accumulator.

## Known issues

| Issue | Reason |
| --- | --- |
| The start-up, SNR and jitter targets are missed on the model (figures above) | The reset step sizes are too small to converge within the budget, the canceller step scales with the digital gain, the non-reference pairs keep a fractional phase offset at 100 m, and an 18 dB fixed-point gap to the double-precision model at 1 m is not yet explained |
| The digital gain update floors `(e v) >> GAIN_SHIFT`, which biases the gain upward by half an accumulator LSB per qualified window | Found by the target runs. The specification and the RTL still floor, so the bias stays until both change together |
| Master role not built: slew limit, deadband, integrator hold, canceller realignment on a symbol crossing with guard copies, forward and backward wraps with erasures and the second valid pulse | Later work. The phase loop runs the slave-role way in both roles and `pcs_rx_erasure_o` is always 0 |
| APB coefficient window not built, every access answers `PSLVERR` | Later work, so the write-ownership rule, the readback atomicity proof and their tests do not exist yet |
| Cable diagnostics, SNR in dB, the MSE alarm and the retrain on it not built | Later work. The monitor has MSE and impulse counters only |
| No directed test yet for quiet then refresh after echo drift, a half-symbol pair skew, a long data-mode run with bounded taps, or a clip burst freezing adaptation mid-update at the top level | Not written in this landing. Quiet, refresh and clip bursts do occur in the random closed-loop runs |
| The full-size top-level runs are not in CI | They take 6 to 17 minutes each plus about 10 minutes of build, so they run with `make test-full` |
| The target measurements are not in CI | Each takes 10 minutes or more and all three fail today |
| lor_lms misses 600 MHz by 327 ps at the slow corner in unit synthesis | The rounding and leak adds of the update stages map to ripple-carry adders. One fix (per-lane control registers) took it from -14.7 ns to -327 ps, and the next step is a prefix adder or moving the shift work into the read stage |
| `make synth` on the whole design did not finish in this landing | The hierarchical flow maps every Booth instance separately and was still running, so the area target is judged only by the sum of unit syntheses above |
| Coverage is not in CI and has no top-level figure | `make coverage` rebuilds every bench with coverage and took over an hour under load. On the unit benches alone it gave 99.6% of lines and 98.5% of branches after 10 exclusions with reasons (86.4% and 84.7% before them), against the 90% target |
| `make pnr` not run | The release flow is not reached in this landing |
| The two canceller checkers share about 120 lines, and the FFE lanes and the slicer's rebuild lanes repeat one three-slot Booth lane with carry-save accumulation | Found by a duplicate scan at the end of this landing, not yet folded into shared modules because the mutant table points at lines in these files |
| The reference model keeps shifting the decision history in data mode, where the specification and the RTL hold it | Not visible at any port, because the DFE is frozen from export on |
| CI takes longer than its 30-minute aim | The mutant rows each rebuild a bench, the top-level rows need a clean run of every top-level test first, and the LMS visit proof alone takes up to 14 minutes |
