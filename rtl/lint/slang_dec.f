// Waivers for slang lint of the decoder
// Give every waiver its reason in a comment on the line above it.
