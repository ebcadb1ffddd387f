"""Bit-exact reference model of the Lorient-EC receive DSP.

Usage::

    from lormodel import RefModel, Config
    cfg = Config()                      # every register field at its reset value
    cfg.write(addr, value, strobe=0xF)  # APB write, returns False for PSLVERR
    cfg.read(addr)                      # readback, status as held in the last window stepped
    m = RefModel(cfg, reduced=False)
    out = m.step(adc, tx, lpi=0, data_start=0)

step() is called once per window T with ADC word T and transmit word T
(lists of four ints, pair 0 first, signed or raw two's complement) and the
PCS inputs sampled with that word. It returns a StepOut with the values the
block holds at its ports during window T, which depend on words up to T-1
only:

    pga, phase_code, role_master, seq_state, tx_mode, irq
    phase_acquired                 STATUS.PHASE_ACQUIRED
    realign                        ted_all_realign_q: None, or a Realignment
                                   (window, forward) in the window C that
                                   first holds the new code
    rx_valid                       pcs_rx_valid_o pulses in slot 0 of window T
    rx_soft, rx_dec, rx_erasure    per logical lane, signed, held in slot 0;
                                   0 before the first read, and the last
                                   symbol read in a window without a read
    rx_second_valid                pcs_rx_valid_o pulses in slot 1 as well
    rx_second_soft, rx_second_dec, rx_second_erasure
                                   values held in slots 1 and 2
    rx_symbols                     the symbols read for this window, one
                                   (soft, dec, erasure) tuple per pulse
    debug                          internal streams held in window T

The datapath uses m.cfg as it stands when step(T) is called, so a write that
takes effect in window T is applied to cfg before step(T).

Debug streams are per pair (per canceller for nx) and belong to these
indices: ec, nx and est (ec plus the three NEXT estimates) to T-4, xf to T-6,
s to T-8, and the slicer results e, v, x, a, soft, dec, mode, qualify (the
slicer's own bit) and impulse to T-9. Loop values are those held in window T:
q (effective qualify Q[T]), gain, gain_acc, w, blw_acc, phi, integ, ted
(the detector output of window T), clip_block, mse_acc, state, restart
(seq_all_restart_q) and line_offset (o_line). Streams are looked up when first read, so read them
within a few hundred windows.

Other calls:

    m.coefficients()        full registers held in the next window, per group
                            (ec_head, ec_tail, next, ffe, dfe)
    m.coefficients(landed=True)   including the updates read in the last window
    m.export_dfe()          stated DFE taps (register >> 8) per physical pair
    m.set_coefficients(ffe=array, ...)   preload whole registers
    m.reset()               datapath soft reset, registers kept
    m.next_status()         status registers as held in the next window
    m.coef_request(addr, write, wdata, window, slot)
                            one coefficient window access taken in that cycle,
                            returns a CoefAccess (done cycle, err, rdata)

Events of irq_events_t are raised into cfg.irq_status at the start of the
step of the window whose slot-0 cycle carries the pulse. A W1C write of
IRQ_STATUS in that same cycle must be applied before the step, so the bit
stays set. A DIAG_CTRL.START write is taken by the step of the window in
which the write takes effect.
"""

from .config import Config, Settings
from .model import RefModel, StepOut

__all__ = ["Config", "RefModel", "Settings", "StepOut"]
