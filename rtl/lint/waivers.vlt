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

// The macro wrappers also take the reset from read latency 2 only
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_macro_sp.sv" -match "*'rst_n_i'*"
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_macro_1r1w.sv" -match "*'rst_n_i'*"

// Without its register the pipe stage is a wire and leaves the clock open
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_pipe_stage.sv" -match "*'clk_i'*"

// The tile kind indexes a nine-entry table, so its upper bits stay unused
lint_off -rule UNUSEDSIGNAL -file "*bpdc_ram_macro_pkg.sv" -match "*'kind'*"

// The behavioural models of the macros, linted with the macro builds, hold
// one module for each macro in a single file
lint_off -rule DECLFILENAME -file "*bpdc_macro_models.sv"
