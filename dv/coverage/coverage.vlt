`verilator_config
// The testbenches are not measured, only the RTL and the cover points beside this file
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
