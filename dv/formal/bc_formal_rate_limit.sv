module bc_formal_rate_limit #(
    parameter  int NUM_LIMITERS = 5,
    parameter  int DEVICE_ID_W  = 4,
    parameter  int RATE_W       = 2,
    parameter  int BURST_W      = 4,
    localparam int LIMITER_W    = $clog2(NUM_LIMITERS)
) (
    input logic i_clk,
    input logic reset_n,

    input logic [ DEVICE_ID_W-1:0] device,
    input logic                    check_valid,
    input logic [NUM_LIMITERS-1:0] check_hit,
    input logic                    tick,
    input logic                    fill,

    input logic                    match_write,
    input logic                    cfg_write,
    input logic                    throttled_write,
    input logic [   LIMITER_W-1:0] write_index,
    input logic [ DEVICE_ID_W-1:0] write_value,
    input logic [ DEVICE_ID_W-1:0] write_mask,
    input logic                    write_enable,
    input logic [      RATE_W-1:0] write_rate,
    input logic [     BURST_W-1:0] write_burst,
    input logic [NUM_LIMITERS-1:0] write_clear,
    input logic [   LIMITER_W-1:0] read_index,

    input logic [NUM_LIMITERS-1:0] start
);

  // reset in the first cycle and in any later one
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && reset_n;

  // the port registers a hit vector of its own match, which is one-hot or 0
  always_comb begin
    if (rst_n) hit_contract : assume ((check_hit & (check_hit - 1'b1)) == '0);
  end

  logic [NUM_LIMITERS-1:0] hit;
  logic                    refuse;
  logic [ DEVICE_ID_W-1:0] read_value;
  logic [ DEVICE_ID_W-1:0] read_mask;
  logic                    read_enable;
  logic [      RATE_W-1:0] read_rate;
  logic [     BURST_W-1:0] read_burst;
  logic [     BURST_W-1:0] read_tokens;
  logic [NUM_LIMITERS-1:0] throttled;

  bc_rate_limit #(
      .NUM_LIMITERS(NUM_LIMITERS),
      .DEVICE_ID_W (DEVICE_ID_W),
      .RATE_W      (RATE_W),
      .BURST_W     (BURST_W)
  ) u_rate_limit (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_device         (device),
      .o_hit            (hit),
      .i_check_valid    (check_valid),
      .i_check_hit      (check_hit),
      .o_refuse         (refuse),
      .i_tick           (tick),
      .i_fill           (fill),
      .i_match_write    (match_write),
      .i_cfg_write      (cfg_write),
      .i_throttled_write(throttled_write),
      .i_write_index    (write_index),
      .i_write_value    (write_value),
      .i_write_mask     (write_mask),
      .i_write_enable   (write_enable),
      .i_write_rate     (write_rate),
      .i_write_burst    (write_burst),
      .i_write_clear    (write_clear),
      .i_read_index     (read_index),
      .o_read_value     (read_value),
      .o_read_mask      (read_mask),
      .o_read_enable    (read_enable),
      .o_read_rate      (read_rate),
      .o_read_burst     (read_burst),
      .o_read_tokens    (read_tokens),
      .o_throttled      (throttled)
  );

  bc_rate_limit_checker #(
      .NUM_LIMITERS(NUM_LIMITERS),
      .DEVICE_ID_W (DEVICE_ID_W),
      .RATE_W      (RATE_W),
      .BURST_W     (BURST_W)
  ) u_checker (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_device         (device),
      .hit              (hit),
      .i_check_valid    (check_valid),
      .i_check_hit      (check_hit),
      .refuse           (refuse),
      .i_tick           (tick),
      .i_fill           (fill),
      .i_match_write    (match_write),
      .i_cfg_write      (cfg_write),
      .i_throttled_write(throttled_write),
      .i_write_index    (write_index),
      .i_write_value    (write_value),
      .i_write_mask     (write_mask),
      .i_write_enable   (write_enable),
      .i_write_rate     (write_rate),
      .i_write_burst    (write_burst),
      .i_write_clear    (write_clear),
      .i_read_index     (read_index),
      .read_value       (read_value),
      .read_mask        (read_mask),
      .read_enable      (read_enable),
      .read_rate        (read_rate),
      .read_burst       (read_burst),
      .read_tokens      (read_tokens),
      .throttled        (throttled),
      .tokens           (u_rate_limit.tokens_r),
      .i_start          (start)
  );

endmodule
