// lint_waivers.vlt
// Lint waivers, each with its reason
`verilator_config

// Assertions use the reset in disable iff, which is not logic.
lint_off -rule SYNCASYNCNET
