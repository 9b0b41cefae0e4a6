`verilator_config
// only rtl/fe and rtl/ram are measured, and the front end's cover points
coverage_off -file "dv/fe/tb/*"
coverage_off -file "dv/fe/checkers/*"
coverage_off -file "dv/ram/*"
