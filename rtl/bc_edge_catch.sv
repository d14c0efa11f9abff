module bc_edge_catch #(
    parameter int WIDTH = 1
) (
    input  logic [WIDTH-1:0] i_trigger,
    input  logic [WIDTH-1:0] i_arm,
    output logic [WIDTH-1:0] o_held
);

  // The trigger clocks the cell with its data tied high, so a rising edge is
  // held without i_clk, also while the clock is stopped. A level set would
  // miss a short low gap inside a long high pulse. i_arm low clears the cell
  // and must come straight from a flop to keep the clear free of glitches.
  for (genvar i = 0; i < WIDTH; i++) begin : g_cell
    logic held_n;

    DFFASRHQNx1_ASAP7_75t_R u_cell (
        .CLK   (i_trigger[i]),
        .D     (1'b1),
        .RESETN(i_arm[i]),
        .SETN  (1'b1),
        .QN    (held_n)
    );

    assign o_held[i] = !held_n;
  end

endmodule
