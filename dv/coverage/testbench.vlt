`verilator_config
// Count lines and branches of the RTL only
coverage_off -file "dv/*"
