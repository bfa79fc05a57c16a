`verilator_config

// The fault-injection function of the RAM models takes 32-bit row and bit
// numbers so that the testbench can call it without casts.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/wh_ram_1r*.sv" -match "*function variable*"

// The synchronizer's last stage is the design's asynchronous reset by intent.
lint_off -rule SYNCASYNCNET -file "*rtl/common/wh_reset_sync.sv"

// Each build uses one of the two configurations, and some package constants
// serve only one unit or the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/wh_pkg.sv"

// The call-graph prefetch port has no requester yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wh_ifu.sv" -match "*'cgp_ready'*"

// Settings for the micro-op cache, the direction and indirect predictors, the
// call-graph prefetcher and the run-ahead and watchdog controls; their units
// or ports have not landed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wh_ifu.sv" -match "*'settings'*"
