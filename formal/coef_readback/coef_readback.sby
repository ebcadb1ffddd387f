# Coefficient window readback atomicity and write ownership, at the reduced size.
# Requests, owner words and every datapath input are free, and the update
# arithmetic is cut to a free value, because a window write must win whatever it
# is. The checker records the word the owner presents in the tap's slot, requires
# the read to return exactly that word, and requires a write to appear on the
# tap's update port three cycles after the slot.
# Bounded proof (mode bmc) to depth 15, which takes about ten minutes on a loaded
# machine. A read that starts in cycle 1 is checked to its end when the tap's slot
# comes by cycle 12, and a write when it comes by cycle 11, which holds for most
# of the twelve round cycles. Ending every access needs depth 19, and k-induction
# at depth 24 did not close, both beyond the CI time.
# The keep attributes are dropped so that the cut arithmetic leaves the model.
# Run from this folder: sby -f coef_readback.sby
[options]
mode bmc
depth 15

[engines]
smtbmc yices

[script]
read_slang -DLOR_REDUCED -DFORMAL --top lor_lms_formal_top lor_pkg.sv lor_lms_slot_pkg.sv lor_lms_mul.sv lor_lms_update.sv lor_lms_lane.sv lor_lms_dfe_lane.sv lor_lms_window.sv lor_lms.sv lor_lms_coef_chk.sv lor_lms_window_chk.sv lor_lms_coef_bind.sv lor_lms_formal_top.sv
prep -top lor_lms_formal_top
cutpoint lor_lms_update*/w:next_sat
setattr -unset keep

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_lms_slot_pkg.sv
../../rtl/lor_lms_mul.sv
../../rtl/lor_lms_update.sv
../../rtl/lor_lms_lane.sv
../../rtl/lor_lms_dfe_lane.sv
../../rtl/lor_lms_window.sv
../../rtl/lor_lms.sv
../../rtl/chk/lor_lms_coef_chk.sv
../../rtl/chk/lor_lms_window_chk.sv
../../rtl/chk/lor_lms_coef_bind.sv
../lor_lms_formal_top.sv
