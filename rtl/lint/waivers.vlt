// =============================================================================
// waivers.vlt : lint waivers of the whole design, each with its reason
// =============================================================================

`verilator_config

// Package constants are used by the units, not inside the package
lint_off -rule UNUSEDPARAM -file "*bpdc_pkg.sv"

// The released reset drives the asynchronous resets of its domain and is also
// sampled as data by the peer-reset synchronizers of the asynchronous FIFOs
lint_off -rule SYNCASYNCNET -file "*bpdc_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*bpdc_rst_stage.sv"

// The RAM wrappers register their enables only from read latency 2, so at
// latency 1 the reset has no flop to clear
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_1r1w.sv" -match "*'rst_n_i'*"
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_sp.sv" -match "*'rst_n_i'*"
