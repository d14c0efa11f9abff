module bc_bank_rules
  import bc_pkg::*;
  import bc_bank_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    sram_read,
    input logic                    sram_write,
    input logic                    init_done,
    input logic                    sram_ce,
    input logic                    sram_sleep,
    input logic                    sram_waking,
    input logic                    sram_awake,
    input read_stage_t             read_load,
    input flight_t                 read_stage,
    input flight_t                 modify_stage,
    input flight_t                 write_stage,
    input logic                    window_valid[WINDOW_ROWS],
    input logic        [ROW_W-1:0] window_row  [WINDOW_ROWS]
);

  // one sram access a cycle
  // The macro takes no access while it sleeps or in the cycle after, and the
  // bank marks that cycle itself with its awake flag, because the wrapper's
  // own copy of the sleep input misses it when the gate closes at once.
  logic one_access;

  assign one_access = !(sram_read && sram_write) && !(sram_read && !init_done)
      && !(sram_ce && (sram_sleep || sram_waking || !sram_awake));

  // one source for the row in the read stage
  // A row read from the sram must have no copy in a later stage or in the
  // window, and a forwarded row must be held by the stage that it names.
  logic [ROW_W-1:0] row;
  logic             forwarded;
  logic             in_modify;
  logic             in_write;
  logic             in_window;
  logic             window_distinct;
  logic             one_source;

  assign row = read_load.op.row;
  assign forwarded = read_load.from_modify || read_load.from_write || read_load.from_capture;
  assign in_modify = modify_stage.valid && modify_stage.has_row && modify_stage.row == row;
  assign in_write = write_stage.valid && write_stage.has_row && write_stage.row == row;

  always_comb begin
    in_window = 1'b0;
    window_distinct = 1'b1;
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      in_window |= window_valid[e] && window_row[e] == row;
      for (int other = e + 1; other < WINDOW_ROWS; other++) begin
        if (window_valid[e] && window_valid[other] && window_row[e] == window_row[other])
          window_distinct = 1'b0;
      end
    end
  end

  assign one_source = window_distinct && (!(read_stage.valid && read_stage.has_row)
      || (read_load.read != forwarded
      && (!read_load.from_modify || in_modify)
      && (!read_load.from_write || in_write)
      && (!read_load.read || !(in_modify || in_write || in_window))));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
`ifdef PROOF_SRAM_ACCESS
      sram_access_check : assert (one_access);
`endif
`ifdef PROOF_ROW_SOURCE
      row_source_check : assert (one_source);
`endif
    end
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

  // assertions
  sram_access_check :
  assert property (one_access)
  else $error("two sram accesses in one cycle, or one while asleep");

  row_source_check :
  assert property (one_source)
  else $error("row %0d in the read stage does not have exactly one source", row);
`endif

endmodule

bind bc_bitmap_bank bc_bank_rules u_bank_rules (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .sram_read   (o_sram_read),
    .sram_write  (o_sram_write),
    .init_done   (o_init_done),
    .sram_ce     (sram_port.sram_access),
    .sram_sleep  (sram_port.sram_sleep),
    .sram_waking (sram_port.sram.sleep_r),
    .sram_awake  (sram_port.awake_r),
    .read_load   (rmw_stages.read_r),
    .read_stage  (read_stage),
    .modify_stage(modify_stage),
    .write_stage (write_stage),
    .window_valid(issue_stage.window_valid),
    .window_row  (issue_stage.window_row)
);
