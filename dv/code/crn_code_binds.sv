// Code memory checker binds

bind crn_code_store crn_code_store_chk #(.NUM_CORES(NUM_CORES)) u_code_store_chk (.*);

bind crn_code_table crn_code_table_chk u_code_table_chk (.*);

bind crn_code_check crn_code_check_chk u_code_check_chk (.*);
