module DFFASRHQNx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    output logic QN
);

  logic master;
  logic slave;

  // Both latches follow the set and reset levels, not their edges, so a
  // control that is already low when simulation starts still takes effect.
  // Set wins when both are low, as in the library cell.
  always_latch begin
    if (!SETN) master = 1'b1;
    else if (!RESETN) master = 1'b0;
    else if (!CLK) master = D;
  end

  always_latch begin
    if (!SETN) slave = 1'b1;
    else if (!RESETN) slave = 1'b0;
    else if (CLK) slave = master;
  end

  assign QN = !slave;

endmodule
