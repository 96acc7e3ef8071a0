`verilator_config
// Lint waivers, each with its reason

// The synchronizer's last flop drives the asynchronous resets of the design.
// That is its purpose, and its release is synchronous to clk.
lint_off -rule SYNCASYNCNET -file "*common/gmb_reset_sync.sv"

// The package holds the constants of both builds and of the bound checkers,
// so every build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gmb_pkg.sv"

// The vectoring package also holds the fixed read latencies that the units
// and their checkers are built around, and not every unit names each one.
lint_off -rule UNUSEDPARAM -file "*rtl/vec/gmb_vec_pkg.sv"
