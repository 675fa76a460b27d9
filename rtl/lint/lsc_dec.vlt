// Waivers for Verilator lint of the decoder
// Give every waiver its reason in a comment on the line above it.

`verilator_config

// The end of growth is read by the engine's bound checker, which lint does not see
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsc_dec_win_if.sv" -match "*grow_done*"
