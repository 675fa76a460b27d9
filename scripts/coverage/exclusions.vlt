`verilator_config
// Coverage exclusions, read by the coverage build only

// The bound checkers are verification code and never taped out. Their cover
// properties still count, because user coverage ignores these lines.
coverage_off -file "rtl/checkers/*"

// The testbench, reference model and tests are not part of the design.
coverage_off -file "dv/*"

// Cover points waived because no stimulus can reach them, one a line as
// "// cover", the point below the block and the reason. The coverage report
// reads these lines, because coverage_off does not remove cover properties.

// cover u_regs.u_checker.g_refusal[7].c_refusal_reason Refusal reason 7 is not used by the push checks of the interface, and no push refusal in the design gives it.
