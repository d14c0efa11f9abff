[tasks]
nothing_lost
no_duplicate
correct_choice
line_bound

[options]
mode bmc
multiclock on
nothing_lost: depth 40
nothing_lost: skip 39
no_duplicate: depth 40
no_duplicate: skip 39
correct_choice: depth 40
correct_choice: skip 39
line_bound: depth 60
line_bound: skip 59

[engines]
smtbmc yices

[script]
nothing_lost: read_slang -D PROOF_NOTHING_LOST -F sources.f
no_duplicate: read_slang -D PROOF_NO_DUPLICATE -F sources.f
correct_choice: read_slang -D PROOF_CORRECT_CHOICE -F sources.f
line_bound: read_slang -D PROOF_LINE_BOUND -F sources.f
read_verilog -formal -overwrite bc_formal_step.v
prep -flatten -top bc_formal_top
memory_map
opt -fast

[files]
sources.f
bc_formal_step.v
