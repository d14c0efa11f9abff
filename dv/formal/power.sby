[tasks]
accept
answer
hold

[options]
mode prove

[engines]
abc pdr

[script]
accept: read_slang -D SYNTHESIS -D PROOF_ACCEPT bc_pkg.sv bc_sync.sv bc_power.sv bc_formal_power.sv --top bc_formal_power
answer: read_slang -D SYNTHESIS -D PROOF_ANSWER bc_pkg.sv bc_sync.sv bc_power.sv bc_formal_power.sv --top bc_formal_power
hold: read_slang -D SYNTHESIS -D PROOF_HOLD bc_pkg.sv bc_sync.sv bc_power.sv bc_formal_power.sv --top bc_formal_power
prep -top bc_formal_power

[files]
../../rtl/bc_pkg.sv
../../rtl/bc_sync.sv
../../rtl/bc_power.sv
bc_formal_power.sv
