`verilator_config

// The bound checkers are not part of the design and the report leaves them
// out. Their per-tap generate loops would add thousands of points to every
// top-level build, so they get none.
coverage_off -file "*/rtl/chk/*"
