# The deskew proof with backward-realignment placeholders and second reads:
# every entry, placeholders included, leaves once and in order, and a second
# read follows exactly when a read leaves depth + 2 entries. The FIFO is built
# for a largest depth of 2 (4 entries) and checked for 18 cycles, enough to
# fill and wrap it, because the full size does not finish within minutes.
# Run from this folder: sby -f deskew_realign.sby
[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -G MaxDepth=2 --top lor_afe_deskew_formal lor_pkg.sv lor_afe_deskew.sv lor_afe_deskew_formal.sv
prep -top lor_afe_deskew_formal

[files]
../../rtl/lor_pkg.sv
../../rtl/lor_afe_deskew.sv
lor_afe_deskew_formal.sv
