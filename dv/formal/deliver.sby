[tasks]
choice_bound
one_event
frozen_quiet
choice_order

[options]
mode prove

[engines]
abc pdr

[script]
choice_bound: read_slang -D PROOF_CHOICE_BOUND -F deliver.f
one_event: read_slang -D PROOF_ONE_EVENT -F deliver.f
frozen_quiet: read_slang -D PROOF_FROZEN_QUIET -F deliver.f
choice_order: read_slang -D PROOF_CHOICE_ORDER -F deliver.f
prep -flatten -top bc_formal_deliver
memory_map
opt -fast

[files]
deliver.f
../../rtl/bc_pkg.sv
../../rtl/bc_moderation.sv
../../rtl/bc_deliver.sv
../bind/bc_deliver_contract.sv
bc_formal_deliver.sv
