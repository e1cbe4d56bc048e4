// Checker binds of the statistics testbench

bind crn_stats_counter crn_stats_counter_chk #(.ADDEND_W(ADDEND_W)) u_stats_counter_chk (.*);
