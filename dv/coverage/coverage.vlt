`verilator_config

// Only the RTL is measured, so the testbenches and macro models carry no counters.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "syn/*"
