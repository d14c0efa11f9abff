[tasks]
bucket_bound
token_pass
first_match
config_write
bucket_model

[options]
mode prove

[engines]
abc pdr

[script]
bucket_bound: read_slang -D FORMAL -D SYNTHESIS -D PROOF_BUCKET_BOUND bc_pkg.sv bc_rate_limit.sv bc_rate_limit_checker.sv bc_formal_rate_limit.sv --top bc_formal_rate_limit
token_pass: read_slang -D FORMAL -D SYNTHESIS -D PROOF_TOKEN_PASS bc_pkg.sv bc_rate_limit.sv bc_rate_limit_checker.sv bc_formal_rate_limit.sv --top bc_formal_rate_limit
first_match: read_slang -D FORMAL -D SYNTHESIS -D PROOF_FIRST_MATCH bc_pkg.sv bc_rate_limit.sv bc_rate_limit_checker.sv bc_formal_rate_limit.sv --top bc_formal_rate_limit
config_write: read_slang -D FORMAL -D SYNTHESIS -D PROOF_CONFIG_WRITE bc_pkg.sv bc_rate_limit.sv bc_rate_limit_checker.sv bc_formal_rate_limit.sv --top bc_formal_rate_limit
bucket_model: read_slang -D FORMAL -D SYNTHESIS -D PROOF_BUCKET_MODEL bc_pkg.sv bc_rate_limit.sv bc_rate_limit_checker.sv bc_formal_rate_limit.sv --top bc_formal_rate_limit
prep -flatten -top bc_formal_rate_limit
memory_map
opt -fast

[files]
../../rtl/bc_pkg.sv
../../rtl/bc_rate_limit.sv
../bind/bc_rate_limit_checker.sv
bc_formal_rate_limit.sv
