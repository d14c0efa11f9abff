module bc_fakeram_model #(
    parameter  int ROWS = 256,
    parameter  int BITS = 128,
    localparam int AW   = $clog2(ROWS)
) (
    input  logic            clk,
    input  logic            ce_in,
    input  logic            we_in,
    input  logic [  AW-1:0] addr_in,
    input  logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[ROWS];

  // An unknown enable, write enable or address on an access spoils the whole
  // array, as a real macro would. The output after a write is undefined.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int r = 0; r < ROWS; r++) mem[r] <= 'x;
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
