# Every LMS tap is visited within four symbols, at the reduced size.
# Unbounded proof by k-induction (mode prove) at depth 4. The checker's helper
# assertions tie each tap's age to the round position, which makes the visit
# bound inductive in a few cycles, so the induction closes at depth 4 and the
# base case covers the first cycles after reset. The reduced size keeps the full
# slot table rules (three slot classes per lane, 12-cycle round, echo head and
# tail, mixed echo and FFE lanes, NEXT and DFE lanes), so it stands for the full one.
# The keep attributes are dropped, because they would hold the update
# arithmetic in the model although no assertion reads it.
# Run from this folder: sby -f lms_visit.sby
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DLOR_REDUCED -DFORMAL --top lor_lms_formal_top lor_pkg.sv lor_lms_slot_pkg.sv lor_lms_mul.sv lor_lms_update.sv lor_lms_lane.sv lor_lms_dfe_lane.sv lor_lms_window.sv lor_lms.sv lor_lms_chk.sv lor_lms_bind.sv lor_lms_formal_top.sv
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
../../rtl/chk/lor_lms_chk.sv
../../rtl/chk/lor_lms_bind.sv
../lor_lms_formal_top.sv
