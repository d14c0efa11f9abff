module bc_ecc_enc
  import bc_pkg::*;
(
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // hsiao columns are the 56 weight-3 patterns in increasing order, then the
  // eight rotations of 8'h1f, so every check bit covers 26 data bits. the
  // function runs at elaboration only and is kept out of coverage.
  /* verilator coverage_off */
  function automatic logic [CHECK_W-1:0][DATA_W-1:0] check_masks();
    logic [CHECK_W-1:0][DATA_W-1:0] masks;
    logic [CHECK_W-1:0] column;
    int count;
    int used;
    masks = '0;
    used  = 0;
    for (int value = 0; value < 2 ** CHECK_W; value++) begin
      count = 0;
      for (int c = 0; c < CHECK_W; c++) count += (value >> c) & 1;
      if (count == 3 && used < DATA_W - CHECK_W) begin
        for (int c = 0; c < CHECK_W; c++) masks[c][used] = ((value >> c) & 1) == 1;
        used++;
      end
    end
    for (int r = 0; r < CHECK_W; r++) begin
      column = CHECK_W'((16'h001f << r) | (16'h001f >> (CHECK_W - r)));
      for (int c = 0; c < CHECK_W; c++) masks[c][used+r] = column[c];
    end
    return masks;
  endfunction
  /* verilator coverage_on */

  localparam logic [CHECK_W-1:0][DATA_W-1:0] CHECK_MASKS = check_masks();

  always_comb begin
    for (int c = 0; c < CHECK_W; c++) o_check[c] = ^(i_data & CHECK_MASKS[c]);
  end

endmodule
