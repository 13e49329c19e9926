`verilator_config

// Coverage counts the RTL alone
coverage_off -file "dv/*"
