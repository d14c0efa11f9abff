module bc_remap
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int INDEX_W = (NUM_FILES > 1) ? $clog2(NUM_FILES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [SLOT_W-1:0] i_lookup_slot,
    output logic [FILE_W-1:0] o_lookup_file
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
    for (int s = 0; s < NUM_FILES; s++) begin
      if (i_lookup_slot == SLOT_W'(s)) o_lookup_file = slot_file_r[s];
    end
  end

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
