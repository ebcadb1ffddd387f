`verilator_config
// The package carries every shared parameter, and each unit imports only the
// few it needs
lint_off -rule UNUSEDPARAM -file "*lor_pkg.sv"
// The synchronized datapath reset is also read as data by lor_csr, which
// decides coefficient access from it; both sit in the one clock domain
lint_off -rule SYNCASYNCNET -file "*lor_rst_sync.sv"
