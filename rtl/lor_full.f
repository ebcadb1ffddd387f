rtl/lor_pkg.sv
rtl/lor_rst_sync.sv
rtl/lor_booth_mul.sv
rtl/lor_afe_if.sv
rtl/lor_ec.sv
rtl/lor_next.sv
rtl/lor_rxfront.sv
rtl/lor_ffe.sv
rtl/lor_slicer.sv
rtl/lor_lms.sv
rtl/lor_ted.sv
rtl/lor_seq.sv
rtl/lor_mon.sv
rtl/lor_csr.sv
rtl/lor_top.sv
