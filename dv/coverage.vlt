`verilator_config

// the checkers and the reset hook count only their cover properties
coverage_off -file "*/dv/sva/*"
coverage_off -file "*/dv/tb/*"
