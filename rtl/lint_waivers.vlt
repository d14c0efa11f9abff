`verilator_config

// The package holds every shared constant, and some are read only by the
// testbench or mirror the register header.
lint_off -rule UNUSEDPARAM -file "*rtl/bc_pkg.sv"

// Units take the organization sizes as parameters named after the package
// constants that give their full-size defaults, so that reduced builds can set
// them. The parameter hides the package constant on purpose.
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'NUM_*'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'FILES_PER_*'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'WORDS_PER_FILE'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'ROWS_PER_BANK'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'WINDOW_ROWS'"

// The rate limiter takes its widths as parameters in the same way.
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'DEVICE_ID_W'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'RATE_W'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'BURST_W'"
lint_off -rule VARHIDDEN -file "*rtl/bc_*.sv" -match "*upper scope: 'LIMITER_W'"

// The register-port mark of an operation matters only while it waits in its
// bank queue, so the bank pipeline does not read it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_bank_issue.sv" -match "*'i_head_op'[0]*"

// The local doorbell port has no access check, so its remote enable outputs
// are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bc_top.sv" -match "*'o_remote_*'"
