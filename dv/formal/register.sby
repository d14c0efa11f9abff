[tasks]
operation
reply
order

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla
abc pdr

[script]
operation: read_slang -D SYNTHESIS -D PROOF_OPERATION bc_pkg.sv bc_reg_fifo.sv bc_reg_read_buffer.sv bc_reg_port.sv bc_formal_axi_hold.sv bc_formal_register.sv --top bc_formal_register
reply: read_slang -D SYNTHESIS -D PROOF_REPLY bc_pkg.sv bc_reg_fifo.sv bc_reg_read_buffer.sv bc_reg_port.sv bc_formal_axi_hold.sv bc_formal_register.sv --top bc_formal_register
order: read_slang -D SYNTHESIS -D PROOF_ORDER bc_pkg.sv bc_reg_fifo.sv bc_reg_read_buffer.sv bc_reg_port.sv bc_formal_axi_hold.sv bc_formal_register.sv --top bc_formal_register
prep -top bc_formal_register
memory_map
opt -fast

[files]
../../rtl/bc_pkg.sv
../../rtl/bc_reg_fifo.sv
../../rtl/bc_reg_read_buffer.sv
../../rtl/bc_reg_port.sv
bc_formal_axi_hold.sv
bc_formal_register.sv
