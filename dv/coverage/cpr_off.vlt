`verilator_config

// no coverage counters in zm_cpr
coverage_off -file "*/rtl/cpr/*"
