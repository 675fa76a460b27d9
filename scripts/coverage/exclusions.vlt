`verilator_config
// Coverage exclusions, read by the coverage build only

// The bound checkers are verification code and never taped out. Their cover
// properties still count, because user coverage ignores these lines.
coverage_off -file "rtl/checkers/*"

// The testbench, reference model and tests are not part of the design.
coverage_off -file "dv/*"
