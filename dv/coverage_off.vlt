`verilator_config
// No coverage points in the testbench code
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
