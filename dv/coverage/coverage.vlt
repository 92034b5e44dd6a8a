`verilator_config

// The summary reads the RTL's points alone, and counting the testbench's
// and the checkers' on every cycle only slows the run.
coverage_off -file "*dv/tb/*"
coverage_off -file "*rtl/checkers/*"
