`verilator_config
// The single_event_carry test forces the low halves of two counters to just
// below their wrap, rather than counting 2^24 events
lint_off -rule MULTIDRIVEN -file "*crn_stats_counter.sv" -match "*'low_q'*"
