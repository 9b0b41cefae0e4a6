`verilator_config
// only the RTL is measured, and the unit's cover points
coverage_off -file "dv/lsu/tb/*"
coverage_off -file "dv/lsu/checkers/*"
coverage_off -file "dv/tb/*"

// The test tasks, which no_inline.py builds out of line, write no variable that
// an event control or a continuous assignment reads, so Verilator still orders
// the logic correctly.
lint_off -rule IMPURE -file "dv/lsu/tb/*"
