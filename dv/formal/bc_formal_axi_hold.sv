module bc_formal_axi_hold #(
    parameter int WIDTH = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] i_payload
);

  logic             waiting_r;
  logic [WIDTH-1:0] payload_r;

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n && i_valid && !i_ready;
    payload_r <= i_payload;
  end

  // a waiting master keeps its valid and payload
  always_comb begin
    if (i_rst_n && waiting_r) assume (i_valid && i_payload == payload_r);
  end

endmodule
