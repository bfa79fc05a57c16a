`verilator_config

// The fault-injection function of the RAM models takes 32-bit row and bit
// numbers so that the testbench can call it without casts.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/wh_ram_1r*.sv" -match "*function variable*"
