`verilator_config
// only the RTL is measured, and the test plan's cover points
coverage_off -file "dv/tb/*"
coverage_off -file "dv/checkers/*"
coverage_off -file "dv/unit/*"
coverage_off -file "formal/*"
