module bc_remap
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int INDEX_W = (NUM_FILES > 1) ? $clog2(NUM_FILES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [SLOT_W-1:0] i_lookup_slot,
    output logic [FILE_W-1:0] o_lookup_file,
    input  logic [SLOT_W-1:0] i_wired_lookup_slot,
    output logic [FILE_W-1:0] o_wired_lookup_file,

    input  logic                  i_cfg_valid,
    input  cfg_req_t              i_cfg_req,
    output logic                  o_cfg_done,
    output logic [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                  o_cfg_error,

    output logic o_reg_hold,
    input  logic i_reg_drained,

    output logic [FILES_PER_BANK-1:0] o_freeze          [NUM_BANKS],
    input  logic                      i_freeze_quiet    [NUM_BANKS],
    output logic                      o_slot_write_valid[NUM_BANKS],
    output logic [       LOCAL_W-1:0] o_slot_write_file [NUM_BANKS],
    output logic [        SLOT_W-1:0] o_slot_write_slot [NUM_BANKS],

    output logic o_busy
);

  // the maps hold their reset values until the guest swap is added, and both
  // are kept so that a swap can update the slot of a file without a search
  logic [FILE_W-1:0] slot_file_r[NUM_FILES];
  logic [SLOT_W-1:0] file_slot_r[NUM_FILES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_FILES; s++) begin
        slot_file_r[s] <= FILE_W'(s);
        file_slot_r[s] <= SLOT_W'(s);
      end
    end
  end

  // slot lookup
  always_comb begin
    o_lookup_file = '0;
    o_wired_lookup_file = '0;
    for (int s = 0; s < NUM_FILES; s++) begin
      if (i_lookup_slot == SLOT_W'(s)) o_lookup_file = slot_file_r[s];
      if (i_wired_lookup_slot == SLOT_W'(s)) o_wired_lookup_file = slot_file_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cfg_done <= 1'b0;
    else o_cfg_done <= i_cfg_valid;
  end

  assign o_cfg_rdata = '0;
  assign o_cfg_error = 1'b0;
  assign o_reg_hold = 1'b0;
  assign o_busy = 1'b0;
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_freeze[b] = '0;
      o_slot_write_valid[b] = 1'b0;
      o_slot_write_file[b] = '0;
      o_slot_write_slot[b] = '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg_req, i_reg_drained, i_freeze_quiet[0]};

  // the maps are inverse permutations and host slots never move
  for (genvar s = 0; s < NUM_FILES; s++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(slot_file_r[s]) < NUM_FILES && 32'(file_slot_r[s]) < NUM_FILES);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     file_slot_r[slot_file_r[s][INDEX_W-1:0]] == SLOT_W'(s));
    if (s % FILES_PER_CORE == 0) begin : g_host
      assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_file_r[s] == FILE_W'(s));
    end
  end

endmodule
