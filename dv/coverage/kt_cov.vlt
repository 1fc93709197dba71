`verilator_config

// Testbench code is not counted, so it is not instrumented either
coverage_off -file "dv/tb/*"
