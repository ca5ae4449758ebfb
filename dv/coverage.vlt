`verilator_config
coverage_off -file "dv/*"
