`verilator_config

// Count line and branch points in the RTL only
coverage_off -file "dv/*"
