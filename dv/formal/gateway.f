-D FORMAL
-D SYNTHESIS
--top bc_formal_gateway
bc_pkg.sv
DFFASRHQNx1_ASAP7_75t_R.sv
bc_sync.sv
bc_edge_catch.sv
bc_reg_fifo.sv
bc_wired_arbiter.sv
bc_gateway_route.sv
bc_gateway.sv
bc_steering.sv
bc_arbiter_wait.sv
bc_gateway_checker.sv
bc_wired_path.sv
bc_formal_gateway.sv
