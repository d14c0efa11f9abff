module bc_sram_1rw #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 144,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_sleep
);

  localparam int FLOP_LIMIT = 4096;
  localparam int MACRO_ROWS = 256;
  localparam int MACRO_AW = 8;

  logic sleep_r;
  logic access;
  logic read;

  // The macros have no sleep pin, so light sleep is modelled by holding the access
  // enable low while i_sleep is high and in the exit cycle after it falls.
  // sleep_r has no reset because it only delays i_sleep, which the owner drives
  // during reset. A clock that is gated off in the same cycle as i_sleep rises
  // never shows sleep_r high, so the owner must then keep the exit cycle itself.
  always_ff @(posedge i_clk) sleep_r <= i_sleep;

  assign access = i_ce & ~i_sleep & ~sleep_r;
  assign read   = access & ~i_we;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (access && i_we) mem[i_addr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (read) o_rdata <= mem[i_addr];
    end

  end else begin : g_macros

    // column plan: 128-bit macros, then one narrower macro for the rest
    localparam int GROUPS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
    localparam int WIDE_COLUMNS = WIDTH / 128;
    localparam int REST = WIDTH - WIDE_COLUMNS * 128;
    localparam int REST_W = (REST == 0) ? 0 : (REST <= 32) ? 32 : (REST <= 64) ? 64 : 128;
    localparam int PADDED = WIDE_COLUMNS * 128 + REST_W;

    logic [MACRO_AW-1:0] row;
    logic [GROUP_W-1:0] group;
    logic [GROUPS-1:0] read_select_r;
    logic [PADDED-1:0] rdata_selected;
    logic [PADDED-1:0] wdata_padded;
    logic [GROUPS-1:0][PADDED-1:0] rdata_groups;

    assign row = MACRO_AW'(i_addr);
    assign group = GROUP_W'({MACRO_AW'(0), i_addr} >> MACRO_AW);
    assign wdata_padded = PADDED'(i_wdata);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic ce;

      assign ce = access && (int'(group) == g);

      for (genvar c = 0; c < WIDE_COLUMNS; c++) begin : g_wide
        fakeram_256x128 u_ram (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_padded[c*128+:128]),
            .rd_out (rdata_groups[g][c*128+:128])
        );
      end

      if (REST_W == 32) begin : g_rest32
        fakeram7_256x32 u_ram (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_padded[WIDE_COLUMNS*128+:32]),
            .rd_out (rdata_groups[g][WIDE_COLUMNS*128+:32])
        );
      end else if (REST_W == 64) begin : g_rest64
        fakeram_256x64 u_ram (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_padded[WIDE_COLUMNS*128+:64]),
            .rd_out (rdata_groups[g][WIDE_COLUMNS*128+:64])
        );
      end else if (REST_W == 128) begin : g_rest128
        fakeram_256x128 u_ram (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_padded[WIDE_COLUMNS*128+:128]),
            .rd_out (rdata_groups[g][WIDE_COLUMNS*128+:128])
        );
      end
    end

    // The macros hold their output until their next access, so only the group
    // of the last read is remembered. It is kept one-hot because the select
    // sits between the macro outputs and the read stage logic.
    always_ff @(posedge i_clk) begin
      if (read) begin
        for (int g = 0; g < GROUPS; g++) read_select_r[g] <= (int'(group) == g);
      end
    end

    always_comb begin
      rdata_selected = '0;
      for (int g = 0; g < GROUPS; g++) begin
        rdata_selected |= rdata_groups[g] & {PADDED{read_select_r[g]}};
      end
    end

    assign o_rdata = rdata_selected[WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // assertions
  no_access_in_sleep :
  assert property (@(posedge i_clk) i_ce |-> !i_sleep && !sleep_r)
  else $error("access during light sleep or its exit cycle");

  known_access :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}))
  else $error("access with unknown address or write enable");

  address_in_range :
  assert property (@(posedge i_clk) i_ce |-> int'(i_addr) < DEPTH)
  else $error("address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
