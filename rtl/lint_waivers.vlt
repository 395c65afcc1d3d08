// lint_waivers.vlt
// Lint waivers, each with its reason
`verilator_config

// The synchronizer's stages shift into one another as data, and its last
// stage is the asynchronous reset of the core.
lint_off -rule SYNCASYNCNET -file "*/rtl/urn_rst_sync.sv"
