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
  to, and reads the receive outputs in slot 0 of every window.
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
| Window outputs | Constant over the three slots, `pcs_rx_valid_o` high in slot 0 only |
| Outside windows | Idle values in reset and in the cycles before the first strobe |
| Soft reset entry | Outputs idle from the third cycle after the setting write completes |
| Soft reset release | First strobe five cycles after the cycle in which the clearing write completes |
| Writes before the first strobe | Used from window 0, or from window 1 when completed in the first strobe cycle |
| `irq_o` | Registered, so slot 2 of each window shows the registers of slot 1 |
| Interrupt events | A W1C in the window of an event of the same bit leaves that bit unchecked until the next W1C |
| Status reads in reset | STATUS reads 0, the others read the model's reset values |
| `pready_o` | Low in every cycle of `rst_n` low, at least one wait state for a setup phase sampled at the first edge after release |

## Tests

| Test | Size | Content | Wall time |
| --- | --- | --- | --- |
| `test_scoreboard_self_check` | reduced | Word 45 is changed for the model only, the mismatch must show in window 58 | 1 s |
| `test_registers` | reduced | Reset values, RW fields with strobes, walking ones, W1C, PSLVERR, interrupts, reset with first-cycle accesses | 10 to 30 s |
| `test_resets` | reduced | Hardware and soft resets in mid-traffic and in every state, first-cycle accesses, word 0 after every reset | 15 to 45 s |
| `test_random_closed_loop[1-4]` | reduced | 4,000 windows on a 1 to 10 m channel with random skew, map, polarity, clip bursts, impulses and low-power requests | 50 to 150 s |
| `test_full_100m_30k` (slow) | full | The first 30,000 windows on the 100 m channel | 7 to 17 min |
| `test_full_10m_startup` (slow) | full | Reset to data mode on the 10 m channel with short phases | about 6 min |

Wall times exclude the Verilator build, which takes several minutes per size.
Each run writes its coverage to `coverage_<test>.json` in its build folder and
appends its wall time to `top_wall_times.txt` in the build root.
