# One deskew FIFO returns every written symbol once and in order between
# alignments, and an aligned read returns the entry that is exactly the depth
# old. Bounded model check of 30 cycles (15 two-cycle windows without
# realignments), enough to fill the FIFO at the largest depth and read through
# it. deskew_realign.sby adds placeholders and second reads.
# Run from this folder: sby -f deskew.sby
[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang -G Realign=0 --top lor_afe_deskew_formal lor_pkg.sv lor_afe_deskew.sv lor_afe_deskew_formal.sv
prep -top lor_afe_deskew_formal

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_afe_deskew.sv
lor_afe_deskew_formal.sv
