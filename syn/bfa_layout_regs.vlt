`verilator_config

// The barrier number keeps its full width in this layout, so it indexes the
// 8-entry busy vector with three spare bits. The address decode selects a
// barrier only below the configured count.
lint_off -rule WIDTHTRUNC -file "*rtl/bfa_regs.sv" -match "*of var[7:0] requires 3 bit index, not 6 bits*"
