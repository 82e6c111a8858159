`verilator_config

// The lock and barrier numbers keep their full widths in the half-size layout,
// so they index vectors of 128 locks and 32 barriers with one spare bit. The
// address decode selects a lock or barrier only below the configured count.
lint_off -rule WIDTHTRUNC -file "*rtl/bfa_regs.sv" -match "*of var[127:0] requires 7 bit index, not 8 bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/bfa_regs.sv" -match "*of var[31:0] requires 5 bit index, not 6 bits*"
