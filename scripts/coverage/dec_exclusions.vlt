`verilator_config
// Decoder coverage exclusions, read by the coverage build only

// The bound checkers are verification code and never taped out. Their cover
// properties still count, because user coverage ignores these lines.
coverage_off -file "rtl/checkers/*"

// The SRAM macro models stand in for the macros in simulation only, and
// synthesis reads the macros' own views instead.
coverage_off -file "rtl/sram_models/*"

// The testbench, reference model and tests are not part of the design.
coverage_off -file "dv/*"

// Cover points waived because no stimulus can reach them, one a line as
// "// cover", the point below the decoder instance and the reason. The
// coverage report reads these lines, because coverage_off does not remove the
// checkers' cover properties.

// cover u_engine.u_checker.c_start_while_clearing The same checker asserts that the engine is idle whenever a window starts, so the point is reached only when that assertion fails.
