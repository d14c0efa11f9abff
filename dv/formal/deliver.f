-D FORMAL
-D SYNTHESIS
--top bc_formal_deliver
bc_pkg.sv
bc_moderation.sv
bc_deliver.sv
bc_deliver_contract.sv
bc_formal_deliver.sv
