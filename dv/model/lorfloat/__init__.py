"""Double-precision model of the Lorient-EC filters and adaptation.

FloatModel runs the same pipeline as the bit-exact RefModel (cancellers,
summing junction, digital gain, FFE with the main tap fixed at 1.0 and the
reference pair's precursor pinned at 0, DFE in training, modulo slicer in
data mode, the partial-update LMS with its delays, gain, BLW and timing
loops, AGC and the sequencer) with real arithmetic and no rounding or
saturation. It reads its register values from a lormodel Config, so both
models run with the same step sizes and durations. The step sizes are the
fixed-point ones expressed as real numbers through the register LSB of each
group.

    from lormodel import Config
    from lorfloat import FloatModel
    fm = FloatModel(Config(), reduced=False)
    out = fm.step(adc, tx, data_start=0)   # pga, phase_code, seq_state, tx_mode
    fm.e[n]                                # slicer errors of index n, soft units
    fm.export_dfe()                        # real DFE taps per pair, soft units

The ADC words come from the channel, so ADC quantization and the 10-bit
phase code belong to the channel and are shared with the bit-exact model.
The model has no quiet, refresh or output side, which the SNR yardstick does
not need.
"""

from .model import FloatModel

__all__ = ["FloatModel"]
