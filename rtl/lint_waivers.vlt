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

// Wired sources, steering, the wake handshake and quiescence are not built
// yet. Their inputs and the status that they will consume stay in place at the
// top, unread.
lint_off -rule UNUSEDPARAM -file "*rtl/bc_top.sv" -match "*'NUM_CORE_SETS'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_top.sv" -match "*'i_wired'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_top.sv" -match "*'select_busy'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_top.sv" -match "*'db_busy'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_top.sv" -match "*'reg_busy'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_top.sv" -match "*'complete_*'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_power.sv" -match "*'i_wake_ack'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bc_power.sv" -match "*'i_core_awake'"
