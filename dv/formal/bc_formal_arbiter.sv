module bc_formal_arbiter
  import bc_pkg::*;
#(
    parameter int NUM_WIRED  = 12,
    parameter int GROUP_SIZE = 4
) (
    input logic                 i_clk,
    input logic                 reset_n,
    input logic [NUM_WIRED-1:0] request,
    input logic                 enable
);

  // reset in the first cycle and in any later one
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && reset_n;

  logic                 valid;
  logic [  WIRED_W-1:0] index;
  logic [NUM_WIRED-1:0] grant;

  bc_wired_arbiter #(
      .NUM_WIRED (NUM_WIRED),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_request(request),
      .i_enable (enable),
      .o_valid  (valid),
      .o_index  (index),
      .o_grant  (grant)
  );

  // the grant is the request picked
  localparam int INDEX_W = $clog2(NUM_WIRED);

  logic grant_taken;

  assign grant_taken = !valid || (grant[index[INDEX_W-1:0]] && (grant & (grant - 1'b1)) == '0
      && (grant & ~request) == '0);

  always_comb begin
`ifdef PROOF_WAIT_BOUND
    if (rst_n) grant_check : assert (grant_taken && (valid == (enable && request != '0)));
`endif
  end

endmodule
