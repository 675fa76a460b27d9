// Waivers for slang lint
// Give every waiver its reason in a comment on the line above it.
