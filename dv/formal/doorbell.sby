[tasks]
set
response
after_set
read
remote_set
remote_response
remote_after_set
remote_busy

[options]
mode prove
depth 3

[engines]
smtbmc boolector
abc pdr

[script]
set: read_slang -D SYNTHESIS -D PROOF_SET bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
response: read_slang -D SYNTHESIS -D PROOF_RESPONSE bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
after_set: read_slang -D SYNTHESIS -D PROOF_AFTER_SET bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
read: read_slang -D SYNTHESIS -D PROOF_READ bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
remote_set: read_slang -D SYNTHESIS -D PROOF_SET -G REMOTE=1 bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
remote_response: read_slang -D SYNTHESIS -D PROOF_RESPONSE -G REMOTE=1 bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
remote_after_set: read_slang -D SYNTHESIS -D PROOF_AFTER_SET -G REMOTE=1 bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
remote_busy: read_slang -D SYNTHESIS -D PROOF_REMOTE_BUSY -G REMOTE=1 bc_pkg.sv bc_rate_limit.sv bc_doorbell_port.sv bc_formal_axi_hold.sv bc_formal_doorbell.sv --top bc_formal_doorbell
prep -top bc_formal_doorbell
memory_map
opt -fast

[files]
../../rtl/bc_pkg.sv
../../rtl/bc_rate_limit.sv
../../rtl/bc_doorbell_port.sv
bc_formal_axi_hold.sv
bc_formal_doorbell.sv
