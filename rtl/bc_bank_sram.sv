module bc_bank_sram
  import bc_pkg::*;
#(
    parameter  int ROWS_PER_BANK = 1024,
    localparam int ADDR_W        = ROWS_PER_BANK > 1 ? $clog2(ROWS_PER_BANK) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    output logic                           o_gclk,
    input  logic                           i_wake,
    input  logic                           i_head_valid,
    input  logic                           i_rescan_valid,
    input  logic                           i_pipe_busy,
    input  logic        [IDLE_LIMIT_W-1:0] i_idle_limit,
    output logic                           o_run,
    output logic                           o_gated,
    output logic                           o_busy,
    output logic                           o_init_done,
    input  logic                           i_read,
    input  logic        [      ADDR_W-1:0] i_read_row,
    output logic        [    ROW_BITS-1:0] o_rdata,
    input  logic                           i_write_valid,
    input  logic                           i_write_needed,
    input  logic        [      ADDR_W-1:0] i_write_row,
    input  logic        [    ROW_BITS-1:0] i_write_data,
    input  ecc_inject_t                    i_inject,
    input  logic                           i_inject_valid,
    output logic                           o_inject_taken,
    output logic                           o_sram_write
);

  // ungated state
  logic                    init_done_r;
  logic [      ADDR_W-1:0] init_row_r;
  logic                    sleep_r;
  logic                    sleep_nxt;
  logic                    awake_r;
  logic [IDLE_LIMIT_W-1:0] idle_count_r;
  logic [IDLE_LIMIT_W-1:0] idle_count_nxt;
  logic                    activity;
  logic                    wake_any;
  logic                    gclk;

  // sram port
  logic                    write_now;
  logic                    sram_ce;
  logic                    sram_access;
  logic                    sram_sleep;
  logic                    sram_we;
  logic [      ADDR_W-1:0] sram_addr;
  logic [    ROW_BITS-1:0] sram_wdata;
  logic [    ROW_BITS-1:0] inject_mask;

  // clock gate and light sleep
  assign wake_any = i_wake || i_head_valid || i_rescan_valid;
  assign activity = wake_any || i_pipe_busy || !init_done_r;
  assign o_busy   = activity;

  always_comb begin
    idle_count_nxt = idle_count_r;
    if (activity) idle_count_nxt = '0;
    else if (idle_count_r != '1) idle_count_nxt = idle_count_r + 1'b1;
  end

  always_comb begin
    sleep_nxt = sleep_r;
    if (wake_any) sleep_nxt = 1'b0;
    else if (!activity && i_idle_limit != '0 && {1'b0, idle_count_r} + 1'b1 >= {1'b0, i_idle_limit})
      sleep_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleep_r      <= 1'b0;
      awake_r      <= 1'b0;
      idle_count_r <= '0;
    end else begin
      sleep_r      <= sleep_nxt;
      awake_r      <= !sleep_r;
      idle_count_r <= idle_count_nxt;
    end
  end

  // the sram takes no access in the cycle after light sleep ends, so awake_r
  // holds issue off for that cycle
  assign o_run   = init_done_r && !sleep_r && awake_r;
  assign o_gated = sleep_r;

  // reset opens the gate so the gated flops see a one-cycle reset
  bc_clock_gate clock_gate (
      .i_clk    (i_clk),
      .i_en     (!sleep_r || !i_rst_n),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  assign o_gclk = gclk;

  // initialization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r && awake_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == ADDR_W'(ROWS_PER_BANK - 1)) init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // sram port: initialization, then the write stage, then the issue read
  always_comb begin
    for (int b = 0; b < ROW_BITS; b++) begin
      inject_mask[b] = i_inject.first_bit == 8'(b) || (i_inject.two_bits && i_inject.second_bit == 8'(b));
    end
  end

  assign write_now = i_write_valid && i_write_needed;
  assign o_inject_taken = write_now && i_inject_valid;
  assign o_sram_write = write_now;

  always_comb begin
    sram_ce    = 1'b0;
    sram_we    = 1'b0;
    sram_addr  = i_read_row;
    sram_wdata = i_write_data;
    if (!init_done_r) begin
      sram_ce    = awake_r;
      sram_we    = 1'b1;
      sram_addr  = init_row_r;
      sram_wdata = '0;
    end else if (write_now) begin
      sram_ce   = 1'b1;
      sram_we   = 1'b1;
      sram_addr = i_write_row;
      if (i_inject_valid) sram_wdata = sram_wdata ^ inject_mask;
    end else if (i_read) begin
      sram_ce = 1'b1;
    end
  end

  // The bank's own flops may hold anything until the first clock edge in reset,
  // so the macro gets no access and no sleep while the reset is asserted.
  assign sram_access = sram_ce && i_rst_n;
  assign sram_sleep  = sleep_r && i_rst_n;

  bc_sram_1rw #(
      .DEPTH(ROWS_PER_BANK),
      .WIDTH(ROW_BITS)
  ) sram (
      .i_clk  (gclk),
      .i_ce   (sram_access),
      .i_we   (sram_we),
      .i_addr (sram_addr),
      .i_wdata(sram_wdata),
      .o_rdata(o_rdata),
      .i_sleep(sram_sleep)
  );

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

  // initialization time, and issue from its last cycle
  logic [ADDR_W+5:0] init_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) init_cycles_r <= '0;
    else if (!init_done_r) init_cycles_r <= init_cycles_r + 1'b1;
  end

  assert property (!init_done_r |-> int'(init_cycles_r) < ROWS_PER_BANK + 16)
  else $error("initialization past %0d cycles", ROWS_PER_BANK + 16);

  assert property ($rose(init_done_r) |-> o_run)
  else $error("bank holds its queue after initialization");

  // no access while the sram sleeps
  assert property (sleep_r |-> !sram_ce);
  assert property (sleep_r |-> !i_pipe_busy);

  // one sram access a cycle, and writes only after initialization
  assert property (!(i_read && write_now));
  assert property (o_sram_write |-> init_done_r);
  assert property (o_inject_taken |-> o_sram_write);
`endif

endmodule
