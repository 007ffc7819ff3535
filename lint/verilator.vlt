`verilator_config

// The package holds every shared type, size and helper; a unit alone uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tst_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/tst_pkg.sv"

// Each lint run picks one of the eight builds
lint_off -rule UNUSEDPARAM -file "*lint/tst_l2c_builds_pkg.sv"

// Assertions read the reset on the clock through disable iff, which Verilator
// counts as a synchronous use; no flop uses a reset both ways
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_n*'"

// The synchronizer's last flop is the agent's reset net; the same disable iff
// sampling as above makes Verilator see a synchronous use of it
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*u_sync_reset.sync_q'"
