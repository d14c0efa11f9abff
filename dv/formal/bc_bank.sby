[tasks]
row_source_bank0
row_source_bank1
sram_access
nothing_lost_bank0
nothing_lost_bank1
correct_choice_bank0
correct_choice_bank1
no_duplicate_bank0
no_duplicate_bank1
line_bound_bank0
line_bound_bank1

[options]
row_source_bank0: mode prove
row_source_bank1: mode prove
sram_access: mode prove
nothing_lost_bank0: mode prove
nothing_lost_bank1: mode prove
correct_choice_bank0: mode prove
correct_choice_bank1: mode prove
no_duplicate_bank0: mode prove
no_duplicate_bank1: mode prove
line_bound_bank0: mode prove
line_bound_bank1: mode prove
line_bound_bank0: depth 6
line_bound_bank1: depth 6
nothing_lost_bank0: depth 6
nothing_lost_bank1: depth 6
correct_choice_bank0: depth 6
correct_choice_bank1: depth 6
no_duplicate_bank0: depth 6
no_duplicate_bank1: depth 6

[engines]
row_source_bank0: abc pdr
row_source_bank0: abc scorr; dc2; pdr
row_source_bank1: abc pdr
row_source_bank1: abc scorr; dc2; pdr
sram_access: abc pdr
nothing_lost_bank0: smtbmc bitwuzla
nothing_lost_bank0: abc pdr
nothing_lost_bank1: smtbmc bitwuzla
nothing_lost_bank1: abc pdr
correct_choice_bank0: smtbmc bitwuzla
correct_choice_bank0: abc pdr
correct_choice_bank1: smtbmc bitwuzla
correct_choice_bank1: abc pdr
no_duplicate_bank0: smtbmc bitwuzla
no_duplicate_bank0: abc pdr
no_duplicate_bank1: smtbmc bitwuzla
no_duplicate_bank1: abc pdr
line_bound_bank0: smtbmc bitwuzla
line_bound_bank0: abc pdr
line_bound_bank1: smtbmc bitwuzla
line_bound_bank1: abc pdr

[script]
row_source_bank0: read_slang -D PROOF_ROW_SOURCE -G WATCH_BANK=0 -F bc_bank.f
row_source_bank1: read_slang -D PROOF_ROW_SOURCE -G WATCH_BANK=1 -F bc_bank.f
sram_access: read_slang -D PROOF_SRAM_ACCESS -F bc_bank.f
nothing_lost_bank0: read_slang -D PROOF_NOTHING_LOST -D PROOF_COPIES -G WATCH_BANK=0 -F bc_bank.f
nothing_lost_bank1: read_slang -D PROOF_NOTHING_LOST -D PROOF_COPIES -G WATCH_BANK=1 -F bc_bank.f
correct_choice_bank0: read_slang -D PROOF_CORRECT_CHOICE -D PROOF_COPIES -G WATCH_BANK=0 -F bc_bank.f
correct_choice_bank1: read_slang -D PROOF_CORRECT_CHOICE -D PROOF_COPIES -G WATCH_BANK=1 -F bc_bank.f
no_duplicate_bank0: read_slang -D PROOF_NO_DUPLICATE -D PROOF_COPIES -G WATCH_BANK=0 -F bc_bank.f
no_duplicate_bank1: read_slang -D PROOF_NO_DUPLICATE -D PROOF_COPIES -G WATCH_BANK=1 -F bc_bank.f
line_bound_bank0: read_slang -D PROOF_LINE_BOUND -D PROOF_COPIES -G WATCH_BANK=0 -F bc_bank.f
line_bound_bank1: read_slang -D PROOF_LINE_BOUND -D PROOF_COPIES -G WATCH_BANK=1 -F bc_bank.f
prep -flatten -top bc_formal_bank
memory_map
opt -fast
formalff -declockgate

[files]
bc_bank.f
../../rtl/bc_pkg.sv
../../rtl/bc_bank_pkg.sv
../../rtl/bc_ecc_enc.sv
../../rtl/bc_ecc_dec.sv
../../rtl/bc_sram_1rw.sv
../../rtl/bc_clock_gate.sv
../macros/ICGx1_ASAP7_75t_R.sv
../../rtl/bc_coalescer.sv
../../rtl/bc_word_scan.sv
../../rtl/bc_bank_window.sv
../../rtl/bc_bank_sram.sv
../../rtl/bc_bank_issue.sv
../../rtl/bc_bank_rmw.sv
../../rtl/bc_bitmap_bank.sv
../../rtl/bc_select.sv
../../rtl/bc_moderation.sv
../../rtl/bc_deliver.sv
../../rtl/bc_bank_slice.sv
../../rtl/bc_line_router.sv
../bind/bc_bank_contract.sv
../bind/bc_bank_rules.sv
../bind/bc_proof_checker.sv
bc_formal_bank.sv
