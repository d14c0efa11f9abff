module bc_wired_arbiter
  import bc_pkg::*;
#(
    parameter int NUM_WIRED = 256,
    parameter int GROUP_SIZE = (NUM_WIRED < 16) ? NUM_WIRED : 16,
    localparam int NUM_GROUPS = (NUM_WIRED + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int MEMBER_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1,
    localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int INDEX_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_WIRED-1:0] i_request,
    input  logic                 i_enable,
    output logic                 o_valid,
    output logic [  WIRED_W-1:0] o_index,
    output logic [NUM_WIRED-1:0] o_grant
);

  localparam int PADDED = NUM_GROUPS * GROUP_SIZE;
  localparam int SCAN_W = (GROUP_SIZE > NUM_GROUPS) ? GROUP_SIZE : NUM_GROUPS;

  logic [PADDED-1:0] request;
  logic [GROUP_SIZE-1:0] member_request[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] group_request;
  logic [MEMBER_W-1:0] member_pick[NUM_GROUPS];
  logic [GROUP_W-1:0] group_pick;
  logic [MEMBER_W-1:0] member_ptr_r[NUM_GROUPS];
  logic [GROUP_W-1:0] group_ptr_r;

  // first request after the last grant, the last grant itself last
  function automatic int first_after(input logic [SCAN_W-1:0] requests, input int last);
    int   wrapped;
    int   ahead;
    logic found;
    wrapped = 0;
    ahead   = 0;
    found   = 1'b0;
    for (int i = SCAN_W - 1; i >= 0; i--) begin
      if (requests[i]) wrapped = i;
      if (requests[i] && i > last) begin
        ahead = i;
        found = 1'b1;
      end
    end
    return found ? ahead : wrapped;
  endfunction

  // pick within each group, then among groups
  assign request = PADDED'(i_request);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      member_request[g] = request[g*GROUP_SIZE+:GROUP_SIZE];
      group_request[g] = |member_request[g];
      member_pick[g] = MEMBER_W'(first_after(SCAN_W'(member_request[g]), int'(member_ptr_r[g])));
    end
    group_pick = GROUP_W'(first_after(SCAN_W'(group_request), int'(group_ptr_r)));
  end

  assign o_valid = i_enable && |group_request;
  assign o_index = WIRED_W'(int'(group_pick) * GROUP_SIZE + int'(member_pick[group_pick]));

  always_comb begin
    for (int i = 0; i < NUM_WIRED; i++) begin
      o_grant[i] = o_valid && i / GROUP_SIZE == int'(group_pick)
          && i % GROUP_SIZE == int'(member_pick[group_pick]);
    end
  end

  // only the granted group moves its pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_ptr_r <= GROUP_W'(NUM_GROUPS - 1);
      for (int g = 0; g < NUM_GROUPS; g++) member_ptr_r[g] <= MEMBER_W'(GROUP_SIZE - 1);
    end else if (o_valid) begin
      group_ptr_r <= group_pick;
      member_ptr_r[group_pick] <= member_pick[group_pick];
    end
  end

`ifndef SYNTHESIS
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

  assert property ($onehot0(o_grant))
  else $error("wired arbiter granted more than one source");

  assert property (o_valid |-> int'(o_index) < NUM_WIRED && o_grant[o_index[INDEX_W-1:0]]
                   && i_request[o_index[INDEX_W-1:0]])
  else $error("wired grant without its request");

  assert property (|i_request && i_enable |-> o_valid)
  else $error("wired request left waiting while the arbiter was enabled");

  assert property (!i_enable |-> o_grant == '0)
  else $error("wired grant while the arbiter was disabled");
`endif

endmodule
