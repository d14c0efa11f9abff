module bc_steering
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int NUM_CORE_SETS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_cfg_valid,
    input  cfg_req_t              i_cfg_req,
    output logic                  o_cfg_done,
    output logic [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                  o_cfg_error,

    input  logic       i_valid,
    input  wired_msg_t i_msg,
    output logic       o_ready,
    output logic       o_valid,
    output wired_msg_t o_msg,
    input  logic       i_ready,

    input logic [NUM_CORES-1:0] i_core_awake,
    input logic [NUM_CORES-1:0] i_core_waking,

    output logic o_idle
);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cfg_done <= 1'b0;
    else o_cfg_done <= i_cfg_valid;
  end

  assign o_cfg_rdata = '0;
  assign o_cfg_error = 1'b0;
  assign o_ready = i_ready;
  assign o_valid = i_valid;
  assign o_msg = i_msg;
  assign o_idle = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg_req, i_core_awake, i_core_waking};

endmodule
