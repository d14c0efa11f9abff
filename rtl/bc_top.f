rtl/bc_pkg.sv
rtl/bc_sram_1rw.sv
rtl/bc_clock_gate.sv
rtl/bc_sync.sv
rtl/bc_ecc_enc.sv
rtl/bc_ecc_dec.sv
rtl/bc_rate_limit.sv
rtl/bc_doorbell_port.sv
rtl/bc_reg_port.sv
rtl/bc_remap.sv
rtl/bc_edge_catch.sv
rtl/bc_wired_arbiter.sv
rtl/bc_gateway_route.sv
rtl/bc_gateway.sv
rtl/bc_steering.sv
rtl/bc_bank_router.sv
rtl/bc_coalescer.sv
rtl/bc_bank_pkg.sv
rtl/bc_bank_sram.sv
rtl/bc_bank_issue.sv
rtl/bc_bank_rmw.sv
rtl/bc_bitmap_bank.sv
rtl/bc_select.sv
rtl/bc_moderation.sv
rtl/bc_deliver.sv
rtl/bc_line_router.sv
rtl/bc_apb_cfg.sv
rtl/bc_power.sv
rtl/bc_reg_fifo.sv
rtl/bc_reg_read_buffer.sv
rtl/bc_word_scan.sv
rtl/bc_bank_window.sv
rtl/bc_bank_slice.sv
rtl/bc_top.sv
