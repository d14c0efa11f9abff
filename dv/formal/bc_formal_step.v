// Registers clocked by the solver's own step, which only Yosys's Verilog
// front end can express. The SystemVerilog front end reads the ports alone.
module bc_formal_step (
    input  wire [511:0] now,
    output reg  [511:0] last,
    output reg          clk,
    output reg          started
);

`ifndef PROOF_STEP_PORTS
  initial clk = 1'b0;
  initial started = 1'b0;

  always @($global_clock) begin
    last    <= now;
    clk     <= !clk;
    started <= 1'b1;
  end
`endif

endmodule
