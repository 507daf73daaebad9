`verilator_config

// Count line and branch points of the RTL only. Testbench and library code
// stay uninstrumented, which keeps the simulators about a third smaller;
// covergroup bins are still recorded.
coverage_off -file "dv/*"
coverage_off -file "*/verilator/include/*"
