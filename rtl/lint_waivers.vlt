`verilator_config

// The package holds the constants of every unit and of the testbench, so a
// build of the design alone leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/dmn_pkg.sv"

// The reset synchronizer shifts its first stage into the second on the clock
// and clears both asynchronously, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/dmn_reset_sync.sv"

// Every unit with per-context state takes the package's context count as
// the default of a parameter of the same name
lint_off -rule VARHIDDEN -file "*/dmn_*.sv" -match "*'CONTEXTS'*"
