module bc_arbiter_wait #(
    parameter int NUM_WIRED  = 256,
    parameter int GROUP_SIZE = 16
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_WIRED-1:0] request,
    input logic                 grant_valid,
    input logic [NUM_WIRED-1:0] grant
);

  // the arbiter serves full groups, so a short last group counts as full
  localparam int LIMIT = (NUM_WIRED + GROUP_SIZE - 1) / GROUP_SIZE * GROUP_SIZE;
  localparam int WAIT_W = $clog2(LIMIT + 1);

  // grants to others while a source waits
  // The count starts again whenever the source stops requesting, because a
  // level source whose trigger falls no longer has a message waiting.
  logic [NUM_WIRED-1:0] passed;
  logic [NUM_WIRED-1:0] over;
  logic [   WAIT_W-1:0] passed_r   [NUM_WIRED];
  logic                 wait_bound;

  assign passed = request & ~grant & {NUM_WIRED{grant_valid}};

  // counts of every source in one process
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WIRED; s++) begin
      if (!i_rst_n || !request[s] || grant[s]) passed_r[s] <= '0;
      else if (passed[s] && 32'(passed_r[s]) < LIMIT) passed_r[s] <= passed_r[s] + 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_WIRED; s++) over[s] = passed[s] && 32'(passed_r[s]) >= LIMIT - 1;
  end

  assign wait_bound = over == '0;

`ifdef FORMAL
  always_comb begin
`ifdef PROOF_WAIT_BOUND
    if (i_rst_n) wait_bound_check : assert (wait_bound);
`endif
  end
`else
  default clocking @(posedge i_clk);
  endclocking

  // checks start in the second cycle after reset, read through the
  // sampled flop so that every simulator leaves out the same cycle
  logic checks_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b0;
    else checks_on_r <= 1'b1;
  end

  default disable iff (!i_rst_n || !$sampled(
      checks_on_r
  ));

  // grant wait bound
  wait_bound_check :
  assert property (wait_bound)
  else $error("wired source waited behind %0d grants of other sources", LIMIT);
`endif

endmodule

bind bc_wired_arbiter bc_arbiter_wait #(
    .NUM_WIRED (NUM_WIRED),
    .GROUP_SIZE(GROUP_SIZE)
) u_arbiter_wait (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .request    (i_request),
    .grant_valid(o_valid),
    .grant      (o_grant)
);
