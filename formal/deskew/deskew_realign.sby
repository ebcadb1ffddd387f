# The deskew proof with backward-realignment placeholders and second reads, at
# full size (largest depth 14, 16 entries): every entry, placeholders included,
# leaves once and in order, and a second read follows exactly when a read
# leaves depth + 2 entries. k-induction at depth 3 with the invariants of the
# harness. The cover task reaches a read at the largest depth, a placeholder
# read and a second read.
# Run from this folder: sby -f deskew_realign.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top lor_afe_deskew_formal lor_pkg.sv lor_afe_deskew.sv lor_afe_deskew_formal.sv
prep -top lor_afe_deskew_formal

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_afe_deskew.sv
lor_afe_deskew_formal.sv
