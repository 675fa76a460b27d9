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

// Cover points waived because no test of the list reaches them yet, although
// a stimulus could. Each is listed among the known issues.

// cover u_commit.u_commit_checker.c_owed_settled_before_commit No test has a final record accepted between a timeout's phase 0 and its commit edge in the Verilator runs, because the timed-out operations commit within a few cycles of the phase 0.
// cover u_commit.u_commit_checker.c_timeout_with_retire No test has a retire commit while a timed-out operation waits to commit in the Verilator runs; record_timeout_beside_retire puts them in the same round but not in the same cycles.
