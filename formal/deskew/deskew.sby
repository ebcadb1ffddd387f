# One deskew FIFO at full size returns every written symbol once and in order
# without realignments, and an aligned read returns the entry that is exactly
# the depth old. k-induction at depth 3 with the invariants of the harness (the
# write pointer follows the sequence number, every written entry holds its own
# number, the unread count is the reference's). The cover task reaches a read
# at the largest depth. deskew_realign.sby adds placeholders and second reads.
# Run from this folder: sby -f deskew.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 36

[engines]
smtbmc bitwuzla

[script]
read_slang -G Realign=0 --top lor_afe_deskew_formal lor_pkg.sv lor_afe_deskew.sv lor_afe_deskew_formal.sv
prep -top lor_afe_deskew_formal

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_afe_deskew.sv
lor_afe_deskew_formal.sv
