`verilator_config
// The package carries every shared parameter, and each unit imports only the
// few it needs
lint_off -rule UNUSEDPARAM -file "*lor_pkg.sv"
