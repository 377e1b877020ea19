`verilator_config
coverage_off -file "dv/*"
coverage_on -file "dv/coverage/*"
