[tasks]
nothing_lost
no_duplicate
correct_choice
line_bound
sram_access
row_source

[options]
nothing_lost: mode bmc
no_duplicate: mode bmc
correct_choice: mode bmc
line_bound: mode bmc
sram_access: mode prove
row_source: mode prove
depth 36

[engines]
nothing_lost: abc bmc3
no_duplicate: abc bmc3
correct_choice: abc bmc3
line_bound: abc bmc3
sram_access: abc pdr
row_source: abc pdr

[script]
nothing_lost: read_slang -D PROOF_NOTHING_LOST -F bc_bank.f
no_duplicate: read_slang -D PROOF_NO_DUPLICATE -F bc_bank.f
correct_choice: read_slang -D PROOF_CORRECT_CHOICE -F bc_bank.f
line_bound: read_slang -D PROOF_LINE_BOUND -F bc_bank.f
sram_access: read_slang -D PROOF_SRAM_ACCESS -F bc_bank.f
row_source: read_slang -D PROOF_ROW_SOURCE -F bc_bank.f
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
