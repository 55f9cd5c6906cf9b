`verilator_config

// the checkers, the FIFO checker and the reset hook count only their cover properties
coverage_off -file "*/dv/bv_sched/sva/*"
coverage_off -file "*/dv/sva/*"
coverage_off -file "*/dv/tb/*"

// in builds of eight priorities the loop over the ignored PFC classes has no
// iteration, and Verilator still places a line point on it that nothing executes
coverage_off -file "*/rtl/bv_sched_pause.v" -lines 111
