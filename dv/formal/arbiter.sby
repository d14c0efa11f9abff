[tasks]
wait_bound

[options]
mode prove

[engines]
abc pdr

[script]
wait_bound: read_slang -D FORMAL -D SYNTHESIS -D PROOF_WAIT_BOUND bc_pkg.sv bc_wired_arbiter.sv bc_arbiter_wait.sv bc_formal_arbiter.sv --top bc_formal_arbiter
prep -flatten -top bc_formal_arbiter
memory_map
opt -fast

[files]
../../rtl/bc_pkg.sv
../../rtl/bc_wired_arbiter.sv
../bind/bc_arbiter_wait.sv
bc_formal_arbiter.sv
