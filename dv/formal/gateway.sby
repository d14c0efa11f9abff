[tasks]
wait_bound
edge_kept
edge_caught
level_once
route_whole
latency
path

[options]
mode prove
level_once: depth 6
path: depth 2

[engines]
# Yices and Bitwuzla fail while they write the trace of a failed induction
# step, and the error ends the run before pdr gives the trace of a real fault.
# Boolector writes it and leaves pdr running.
level_once: smtbmc boolector
path: smtbmc boolector
abc pdr

[script]
wait_bound: read_slang -D PROOF_WAIT_BOUND -F gateway.f
edge_kept: read_slang -D PROOF_EDGE_KEPT -F gateway.f
edge_caught: read_slang -D PROOF_EDGE_CAUGHT -F gateway.f
level_once: read_slang -D PROOF_LEVEL_ONCE -F gateway.f
route_whole: read_slang -D PROOF_ROUTE_WHOLE -F gateway.f
latency: read_slang -D PROOF_LATENCY -F gateway.f
path: read_slang -D PROOF_PATH -F gateway.f
prep -flatten -top bc_formal_gateway
memory_map
techmap
opt -fast
setundef -anyseq

[files]
gateway.f
../../rtl/bc_pkg.sv
../macros/DFFASRHQNx1_ASAP7_75t_R.sv
../../rtl/bc_sync.sv
../../rtl/bc_edge_catch.sv
../../rtl/bc_reg_fifo.sv
../../rtl/bc_wired_arbiter.sv
../../rtl/bc_gateway_route.sv
../../rtl/bc_gateway.sv
../../rtl/bc_steering.sv
../bind/bc_arbiter_wait.sv
../bind/bc_gateway_checker.sv
../bind/bc_wired_path.sv
bc_formal_gateway.sv
