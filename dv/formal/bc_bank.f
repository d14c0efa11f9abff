-D FORMAL
-D SYNTHESIS
--top bc_formal_bank
bc_pkg.sv
bc_bank_pkg.sv
bc_ecc_enc.sv
bc_ecc_dec.sv
bc_sram_1rw.sv
bc_clock_gate.sv
ICGx1_ASAP7_75t_R.sv
bc_coalescer.sv
bc_word_scan.sv
bc_bank_window.sv
bc_bank_sram.sv
bc_bank_issue.sv
bc_bank_rmw.sv
bc_bitmap_bank.sv
bc_select.sv
bc_moderation.sv
bc_deliver.sv
bc_bank_slice.sv
bc_line_router.sv
bc_bank_contract.sv
bc_bank_rules.sv
bc_proof_checker.sv
bc_formal_bank.sv
