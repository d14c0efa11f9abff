module bc_port_contract #(
    parameter int NUM_FILES = 512,
    parameter int NUM_BANKS = 8
) (
    input logic i_clk,
    input logic i_rst_n
);

`ifndef SYNTHESIS
  import bc_pkg::*;

  localparam int SOURCE_REGISTER = 2;
  localparam int TAGS = 1 << TAG_W;

  default clocking @(posedge i_clk);
  endclocking

  // checks start in the second cycle after reset, read through the
  // sampled flop so that every simulator leaves out the same cycle
  logic checks_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b0;
    else checks_on_r <= 1'b1;
  end

  default disable iff (!i_rst_n || !$sampled(checks_on_r));

  // masters hold a valid and its payload until the port takes it
  a_db_aw_held :
  assert property (bc_top.i_db_awvalid && !bc_top.o_db_awready |=> bc_top.i_db_awvalid
      && $stable({bc_top.i_db_awid, bc_top.i_db_awaddr, bc_top.i_db_awlen, bc_top.i_db_awsize,
                  bc_top.i_db_awburst}));
  a_db_w_held :
  assert property (bc_top.i_db_wvalid && !bc_top.o_db_wready |=> bc_top.i_db_wvalid
      && $stable({bc_top.i_db_wdata, bc_top.i_db_wstrb, bc_top.i_db_wlast}));
  a_db_ar_held :
  assert property (bc_top.i_db_arvalid && !bc_top.o_db_arready |=> bc_top.i_db_arvalid
      && $stable({bc_top.i_db_arid, bc_top.i_db_araddr, bc_top.i_db_arlen, bc_top.i_db_arsize,
                  bc_top.i_db_arburst}));
  a_rd_aw_held :
  assert property (bc_top.i_rd_awvalid && !bc_top.o_rd_awready |=> bc_top.i_rd_awvalid
      && $stable({bc_top.i_rd_awid, bc_top.i_rd_awaddr, bc_top.i_rd_awlen, bc_top.i_rd_awsize,
                  bc_top.i_rd_awburst}));
  a_rd_w_held :
  assert property (bc_top.i_rd_wvalid && !bc_top.o_rd_wready |=> bc_top.i_rd_wvalid
      && $stable({bc_top.i_rd_wdata, bc_top.i_rd_wstrb, bc_top.i_rd_wlast}));
  a_rd_ar_held :
  assert property (bc_top.i_rd_arvalid && !bc_top.o_rd_arready |=> bc_top.i_rd_arvalid
      && $stable({bc_top.i_rd_arid, bc_top.i_rd_araddr, bc_top.i_rd_arlen, bc_top.i_rd_arsize,
                  bc_top.i_rd_arburst}));
  a_rg_aw_held :
  assert property (bc_top.i_rg_awvalid && !bc_top.o_rg_awready |=> bc_top.i_rg_awvalid
      && $stable({bc_top.i_rg_awid, bc_top.i_rg_awaddr, bc_top.i_rg_awlen, bc_top.i_rg_awsize,
                  bc_top.i_rg_awburst}));
  a_rg_w_held :
  assert property (bc_top.i_rg_wvalid && !bc_top.o_rg_wready |=> bc_top.i_rg_wvalid
      && $stable({bc_top.i_rg_wdata, bc_top.i_rg_wstrb, bc_top.i_rg_wlast}));
  a_rg_ar_held :
  assert property (bc_top.i_rg_arvalid && !bc_top.o_rg_arready |=> bc_top.i_rg_arvalid
      && $stable({bc_top.i_rg_arid, bc_top.i_rg_araddr, bc_top.i_rg_arlen, bc_top.i_rg_arsize,
                  bc_top.i_rg_arburst}));

  // slot table changes only while the register port is held and drained
  // The entries and the hold are registered here and compared as plain
  // values, because Verilator cannot take $changed of an array element
  // reached by hierarchical name.
  logic moving_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) moving_r <= 1'b0;
    else moving_r <= bc_top.reg_hold && bc_top.reg_drained;
  end

  for (genvar s = 0; s < NUM_FILES; s++) begin : g_slot
    logic [FILE_W-1:0] slot_file;
    logic [FILE_W-1:0] slot_file_r;

    assign slot_file = bc_top.u_remap.slot_file_r[s];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) slot_file_r <= FILE_W'(s);
      else slot_file_r <= slot_file;
    end

    a_slot_file_still :
    assert property (slot_file != slot_file_r |-> moving_r);
  end

  // bank replies answer an open read of the register port, from its own bank
  // Tags are tracked over all banks together, not per bank as in the bank
  // contract, so that a tag reused in a second bank while still open in the
  // first fails when the first bank replies.
  logic read_push;
  logic [TAGS-1:0] tag_open_r;
  logic [BANK_W-1:0] tag_bank_r[TAGS];
  bank_req_t register_req;

  assign register_req = bc_top.req[SOURCE_REGISTER];
  assign read_push = bc_top.req_valid[SOURCE_REGISTER] && bc_top.req_ready[SOURCE_REGISTER]
      && register_req.op.kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND, OP_CLAIM, OP_TOP,
                                      OP_REG_READ};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_open_r <= '0;
      tag_bank_r <= '{default: '0};
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bc_top.bank_resp_valid[b]) tag_open_r[bc_top.bank_resp[b].tag] <= 1'b0;
      end
      if (read_push) begin
        tag_open_r[register_req.op.tag] <= 1'b1;
        tag_bank_r[register_req.op.tag] <= register_req.bank;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_reply_open :
    assert property (bc_top.bank_resp_valid[b] |-> tag_open_r[bc_top.bank_resp[b].tag]
        && tag_bank_r[bc_top.bank_resp[b].tag] == BANK_W'(b));
  end

  // the clock controller moves the request only on an answer
  a_qreqn_fall :
  assert property ($fell(bc_top.i_qreqn) |-> bc_top.o_qacceptn && !bc_top.o_qdeny);
  a_qreqn_rise :
  assert property ($rose(bc_top.i_qreqn) |-> !bc_top.o_qacceptn || bc_top.o_qdeny);
`endif

endmodule

`ifndef FORMAL
bind bc_top bc_port_contract #(
    .NUM_FILES(NUM_FILES),
    .NUM_BANKS(NUM_BANKS)
) u_port_contract (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
`endif
