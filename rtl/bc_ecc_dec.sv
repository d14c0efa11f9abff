module bc_ecc_dec
  import bc_pkg::*;
(
    input  logic      [ DATA_W-1:0] i_data,
    input  logic      [CHECK_W-1:0] i_check,
    output logic      [ DATA_W-1:0] o_data,
    output ecc_kind_e               o_kind
);

  localparam logic [DATA_W-1:0][CHECK_W-1:0] DATA_COLUMNS = ecc_columns();

  logic [CHECK_W-1:0] expected;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_hit;

  bc_ecc_enc encoder (
      .i_data (i_data),
      .o_check(expected)
  );

  assign syndrome  = expected ^ i_check;
  assign check_hit = syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0;

  always_comb begin
    for (int b = 0; b < DATA_W; b++) flip[b] = syndrome == DATA_COLUMNS[b];
  end

  assign o_data = i_data ^ flip;

  // odd syndromes that match no column are treated as uncorrectable
  always_comb begin
    if (syndrome == '0) o_kind = ECC_NONE;
    else if (check_hit || |flip) o_kind = ECC_SINGLE;
    else o_kind = ECC_DOUBLE;
  end

endmodule
