// Waivers for Verilator lint of the decoder
// Give every waiver its reason in a comment on the line above it.

`verilator_config
