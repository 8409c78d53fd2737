`verilator_config
// Generated constant tables carry no coverage points (exclusions.csv gives the reason)
coverage_off -file "*/mcf_twiddle_table.v"
coverage_off -file "*/mcf_nco_table.v"
coverage_off -file "*/mcf_inverse_table.v"
