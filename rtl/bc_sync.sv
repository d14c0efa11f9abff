module bc_sync #(
    parameter int               WIDTH       = 1,
    parameter int               STAGES      = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  (* async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r[0] <= i_d;
      for (int s = 1; s < STAGES; s++) stage_r[s] <= stage_r[s-1];
    end
  end

  assign o_q = stage_r[STAGES-1];

  if (STAGES < 1) begin : g_bad_stages
    $error("bc_sync needs at least one stage");
  end

endmodule
