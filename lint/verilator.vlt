`verilator_config

// The fault-injection function of the RAM models takes 32-bit row and bit
// numbers so that the testbench can call it without casts.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/wh_ram_1r*.sv" -match "*function variable*"

// The synchronizer's last stage is the design's asynchronous reset by intent.
lint_off -rule SYNCASYNCNET -file "*rtl/common/wh_reset_sync.sv"

// Each build uses one of the two configurations, and some package constants
// serve only one unit or the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/wh_pkg.sv"
