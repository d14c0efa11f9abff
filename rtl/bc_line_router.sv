module bc_line_router
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_line_valid[NUM_BANKS],
    input line_event_t i_line      [NUM_BANKS],

    output logic [NUM_FILES-1:0] o_irq,
    output logic [NUM_CORES-1:0] o_core_line
);

  logic [NUM_FILES-1:0] irq_r;
  logic [NUM_FILES-1:0] irq_nxt;

  always_comb begin
    irq_nxt = irq_r;
    for (int s = 0; s < NUM_FILES; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_line_valid[b] && i_line[b].slot == SLOT_W'(s)) irq_nxt[s] = i_line[b].level;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_r <= '0;
    else irq_r <= irq_nxt;
  end

  assign o_irq = irq_r;

  // per-core summaries for steering and the wake handshake
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      o_core_line[c] = |irq_r[c*FILES_PER_CORE+:FILES_PER_CORE];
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

  // a slot is driven by one bank at a time
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    assert property (i_line_valid[b] |-> 32'(i_line[b].slot) < NUM_FILES);
    for (genvar other = b + 1; other < NUM_BANKS; other++) begin : g_pair
      assert property (i_line_valid[b] && i_line_valid[other]
          |-> i_line[b].slot != i_line[other].slot);
    end
  end
`endif

endmodule
