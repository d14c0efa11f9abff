module bc_bank_window
  import bc_pkg::*;
#(
    parameter int ENTRIES = WINDOW_ROWS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ENTRIES-1:0] i_lookup_select,
    output logic               o_hit,
    output logic [ DATA_W-1:0] o_hit_pend,
    output logic [ DATA_W-1:0] o_hit_en,
    output logic               o_entry_valid  [ENTRIES],
    output logic [  ROW_W-1:0] o_entry_row    [ENTRIES],
    input  logic               i_fill_valid,
    input  logic [  ROW_W-1:0] i_fill_row,
    input  logic [ DATA_W-1:0] i_fill_pend,
    input  logic [ DATA_W-1:0] i_fill_en
);

  localparam int AGE_W = $clog2(ENTRIES);
  localparam int INDEX_W = AGE_W;

  logic               valid_r      [ENTRIES];
  logic               valid_nxt    [ENTRIES];
  logic [  ROW_W-1:0] row_r        [ENTRIES];
  logic [  ROW_W-1:0] row_nxt      [ENTRIES];
  logic [  AGE_W-1:0] age_r        [ENTRIES];
  logic [  AGE_W-1:0] age_nxt      [ENTRIES];
  logic [ DATA_W-1:0] pend_r       [ENTRIES];
  logic [ DATA_W-1:0] en_r         [ENTRIES];
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] fill_match;
  logic [INDEX_W-1:0] target;
  logic [  AGE_W-1:0] target_age;

  // lookup
  always_comb begin
    o_hit_pend = '0;
    o_hit_en   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      lookup_match[e] = valid_r[e] && i_lookup_select[e];
      if (lookup_match[e]) begin
        o_hit_pend |= pend_r[e];
        o_hit_en |= en_r[e];
      end
    end
  end

  assign o_hit = |lookup_match;
  assign o_entry_valid = valid_r;
  assign o_entry_row = row_r;

  // refresh a resident row or replace the least recently used entry
  always_comb begin
    target = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      fill_match[e] = valid_r[e] && row_r[e] == i_fill_row;
      if (age_r[e] == AGE_W'(ENTRIES - 1)) target = INDEX_W'(e);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (fill_match[e]) target = INDEX_W'(e);
    end
    target_age = age_r[target];
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      valid_nxt[e] = valid_r[e];
      row_nxt[e]   = row_r[e];
      age_nxt[e]   = age_r[e];
      if (i_fill_valid) begin
        if (INDEX_W'(e) == target) begin
          valid_nxt[e] = 1'b1;
          row_nxt[e]   = i_fill_row;
          age_nxt[e]   = '0;
        end else if (age_r[e] < target_age) begin
          age_nxt[e] = age_r[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n) begin
        valid_r[e] <= 1'b0;
        row_r[e]   <= '0;
        age_r[e]   <= AGE_W'(e);
      end else begin
        valid_r[e] <= valid_nxt[e];
        row_r[e]   <= row_nxt[e];
        age_r[e]   <= age_nxt[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_fill_valid && INDEX_W'(e) == target) begin
        pend_r[e] <= i_fill_pend;
        en_r[e]   <= i_fill_en;
      end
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

  // ages stay a permutation and resident rows stay distinct
  for (genvar a = 0; a < ENTRIES; a++) begin : gen_invariants
    for (genvar b = a + 1; b < ENTRIES; b++) begin : gen_pairs
      assert property (age_r[a] != age_r[b]);
      assert property (!(valid_r[a] && valid_r[b] && row_r[a] == row_r[b]));
    end
  end

  assert property ($onehot0(lookup_match));

`endif

endmodule
