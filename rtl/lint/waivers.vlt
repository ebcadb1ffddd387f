`verilator_config
// The transmit line is one wide bus of every age, so its zero reset replicates
// past the default limit
lint_off -rule WIDTHCONCAT -file "*lor_afe_if.sv"
// The package carries every shared parameter, and each unit imports only the
// few it needs
lint_off -rule UNUSEDPARAM -file "*lor_pkg.sv"
