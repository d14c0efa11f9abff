module bc_deliver_contract
  import bc_pkg::*;
#(
    parameter int FILES_PER_BANK = 64
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      slot_write_valid,
    input logic [       LOCAL_W-1:0] slot_write_file,
    input logic [FILES_PER_BANK-1:0] freeze
);

  // slot writes only to frozen files
  // The file must also have been frozen in the cycle before, because an event
  // chosen then takes its slot in the cycle of the write.
  logic [FILES_PER_BANK-1:0] freeze_r;
  logic                      write_frozen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freeze_r <= '0;
    else freeze_r <= freeze;
  end

  always_comb begin
    write_frozen = 1'b1;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      if (slot_write_valid && slot_write_file == LOCAL_W'(f))
        write_frozen = freeze[f] && freeze_r[f];
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) slot_write_contract : assume (write_frozen);
  end
`else
  default clocking @(posedge i_clk);
  endclocking

  // checks start in the second cycle after reset, read through the
  // sampled flop so that every simulator leaves out the same cycle
  logic checks_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b0;
    else checks_on_r <= 1'b1;
  end

  default disable iff (!i_rst_n || !$sampled(
      checks_on_r
  ));

  // assertions
  slot_write_contract :
  assert property (write_frozen)
  else $error("slot write to local file %0d, which was not frozen for two cycles", slot_write_file);
`endif

endmodule

bind bc_deliver bc_deliver_contract #(
    .FILES_PER_BANK(FILES_PER_BANK)
) u_deliver_contract (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .slot_write_valid(i_slot_write_valid),
    .slot_write_file (i_slot_write_file),
    .freeze          (i_freeze)
);
