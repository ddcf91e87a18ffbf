// Lint waivers
//
// One lint_off line for each waiver, limited by -file and, where it helps,
// -match, with the reason in a comment above it.
`verilator_config
