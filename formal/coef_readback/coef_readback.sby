# Coefficient window readback atomicity and write ownership, at the reduced size.
# Requests, owner words, realignments, alignment blocks and every datapath
# input are free, except that realignments keep lor_ted's spacing of CrossHold
# windows and every pair's block has the shape lor_align gives it (whole
# windows, 29 long, a window apart at least). Blocks of different pairs are
# free against each other and against the realignments. The checker records
# the word the owner presents in the tap's slot, requires the read to return
# exactly that word, and requires a write to appear on the tap's update port
# three cycles after the slot, or a round later when the slot falls in the hold
# of an event that concerns the tap.
# The prove task is k-induction at depth 4. The invariants of
# lor_lms_coef_inv_chk.sv tie every state that an access keeps across many
# cycles (stage, age, decoded lane, round cycle and pair, write word, carry,
# block history) to the checker, so no access has to be followed from its
# request to its end.
# The cover task shows that a read, a write, a write carried by a realignment,
# a write carried by an alignment move and a refused access each reach their
# end, so the assumptions leave the proof something to check.
# Run from this folder: sby -f coef_readback.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -DLOR_REDUCED -DFORMAL --top lor_lms_formal_top lor_pkg.sv lor_lms_slot_pkg.sv lor_lms_mul.sv lor_lms_update.sv lor_lms_lane.sv lor_lms_dfe_lane.sv lor_lms_window.sv lor_lms.sv lor_lms_coef_chk.sv lor_lms_window_chk.sv lor_lms_coef_bind.sv lor_lms_coef_inv_chk.sv lor_lms_coef_inv_bind.sv lor_lms_formal_top.sv
prep -top lor_lms_formal_top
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
lor_lms_coef_inv_chk.sv
lor_lms_coef_inv_bind.sv
../lor_lms_formal_top.sv
