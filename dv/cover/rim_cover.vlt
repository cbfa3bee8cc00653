`verilator_config

// Measure only the design
// The testbenches, the bound checkers and the simulation models of the
// register-file macros are left out of line and branch coverage.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/unit/*"
coverage_off -file "*_checker.sv"
coverage_off -file "rtl/common/models/*"
