module bc_power
  import bc_pkg::*;
#(
  parameter int NUM_CORES = 128
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_bus_active,
  input  logic                 i_active,
  input  logic                 i_idle,
  input  logic [NUM_CORES-1:0] i_core_line,
  output logic                 o_hold,
  input  logic [NUM_CORES-1:0] i_wake_ack,
  input  logic [NUM_CORES-1:0] i_core_awake,
  output logic [NUM_CORES-1:0] o_wake_req,
  input  logic                 i_qreqn,
  output logic                 o_qacceptn,
  output logic                 o_qdeny,
  output logic                 o_qactive
);

  logic qdeny_r;
  logic qactive_r;

  // quiescence is always refused until the block can drain itself
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qdeny_r   <= 1'b0;
      qactive_r <= 1'b0;
    end else begin
      qdeny_r   <= !i_qreqn;
      qactive_r <= i_bus_active;
    end
  end

  assign o_qacceptn = 1'b1;
  assign o_qdeny = qdeny_r;
  assign o_qactive = qactive_r;
  assign o_wake_req = '0;
  assign o_hold = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{i_active, i_idle, i_core_line, i_wake_ack, i_core_awake};

  // q-channel handshake
  a_deny_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_qreqn |=> o_qdeny);
  a_never_accepted :
  assert property (@(posedge i_clk) o_qacceptn);

endmodule
