module bc_gateway
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    parameter int NUM_CORE_SETS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_WIRED-1:0] i_wired,

    input  logic                  i_cfg_valid,
    input  cfg_req_t              i_cfg_req,
    output logic                  o_cfg_done,
    output logic [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                  o_cfg_error,

    output logic       o_steer_valid,
    output wired_msg_t o_steer_msg,
    input  logic       i_steer_ready,
    input  logic       i_steered_valid,
    input  wired_msg_t i_steered_msg,
    output logic       o_steered_ready,

    output logic [SLOT_W-1:0] o_lookup_slot,
    input  logic [FILE_W-1:0] i_lookup_file,

    output logic      o_req_valid,
    output bank_req_t o_req,
    input  logic      i_req_ready,

    input logic              i_complete_valid,
    input logic [FILE_W-1:0] i_complete_file,
    input logic [  ID_W-1:0] i_complete_id,

    output logic o_drop,
    output logic o_idle,
    output logic o_active
);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cfg_done <= 1'b0;
    else o_cfg_done <= i_cfg_valid;
  end

  assign o_cfg_rdata = '0;
  assign o_cfg_error = 1'b0;
  assign o_steer_valid = 1'b0;
  assign o_steer_msg = '0;
  assign o_steered_ready = 1'b1;
  assign o_lookup_slot = '0;
  assign o_req_valid = 1'b0;
  assign o_req = '0;
  assign o_drop = 1'b0;
  assign o_idle = 1'b1;
  assign o_active = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{i_wired, i_cfg_req, i_steer_ready, i_steered_valid, i_steered_msg,
                           i_lookup_file, i_req_ready, i_complete_valid, i_complete_file,
                           i_complete_id};

endmodule
