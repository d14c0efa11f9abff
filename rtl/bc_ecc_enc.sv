module bc_ecc_enc
  import bc_pkg::*;
(
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam logic [DATA_W-1:0][CHECK_W-1:0] DATA_COLUMNS = ecc_columns();

  always_comb begin
    for (int c = 0; c < CHECK_W; c++) begin
      o_check[c] = 1'b0;
      for (int d = 0; d < DATA_W; d++) o_check[c] ^= i_data[d] & DATA_COLUMNS[d][c];
    end
  end

endmodule
