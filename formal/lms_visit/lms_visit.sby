# Every LMS tap is visited within four symbols, at the reduced size.
# Unbounded proof by k-induction (mode prove) at depth 16. The base case covers
# reset and the whole first round, and the checker's helper assertions tie each
# tap's age to the round position, so the induction step closes within it.
# Run from this folder: sby -f lms_visit.sby
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -DLOR_REDUCED -DFORMAL --top lor_lms_visit_top lor_pkg.sv lor_lms_slot_pkg.sv lor_booth_mul.sv lor_lms_update.sv lor_lms_lane.sv lor_lms_dfe_lane.sv lor_lms.sv lor_lms_chk.sv lor_lms_bind.sv lor_lms_visit_top.sv
prep -top lor_lms_visit_top

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_lms_slot_pkg.sv
../../rtl/lor_booth_mul.sv
../../rtl/lor_lms_update.sv
../../rtl/lor_lms_lane.sv
../../rtl/lor_lms_dfe_lane.sv
../../rtl/lor_lms.sv
../../rtl/chk/lor_lms_chk.sv
../../rtl/chk/lor_lms_bind.sv
lor_lms_visit_top.sv
