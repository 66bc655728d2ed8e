// Bourget-DSP lint waivers

`verilator_config

// The package holds the constants of every unit and of the testbench, so
// each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/common/bgt_pkg.sv"

// The timing loop's frequency sum is one bit wider than I so that it never
// wraps. Its top bit is never read because a sum that needs it is clamped.
lint_off -rule UNUSEDSIGNAL -file "*/timing/bgt_timing.sv" -match "*'loop_freq_sum'*"
