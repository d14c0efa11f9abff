module bc_rate_limit
  import bc_pkg::*;
#(
    parameter  int NUM_LIMITERS = bc_pkg::NUM_LIMITERS,
    parameter  int DEVICE_ID_W  = bc_pkg::DEVICE_ID_W,
    parameter  int RATE_W       = bc_pkg::RATE_W,
    parameter  int BURST_W      = bc_pkg::BURST_W,
    localparam int LIMITER_W    = $clog2(NUM_LIMITERS)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // match, in the pairing cycle
    input  logic [ DEVICE_ID_W-1:0] i_device,
    output logic [NUM_LIMITERS-1:0] o_hit,
    // decision, in the check stage
    input  logic                    i_check_valid,
    input  logic [NUM_LIMITERS-1:0] i_check_hit,
    output logic                    o_refuse,
    // refill
    input  logic                    i_tick,
    input  logic                    i_fill,
    // configuration writes
    input  logic                    i_match_write,
    input  logic                    i_cfg_write,
    input  logic                    i_throttled_write,
    input  logic [   LIMITER_W-1:0] i_write_index,
    input  logic [ DEVICE_ID_W-1:0] i_write_value,
    input  logic [ DEVICE_ID_W-1:0] i_write_mask,
    input  logic                    i_write_enable,
    input  logic [      RATE_W-1:0] i_write_rate,
    input  logic [     BURST_W-1:0] i_write_burst,
    input  logic [NUM_LIMITERS-1:0] i_write_clear,
    // read back
    input  logic [   LIMITER_W-1:0] i_read_index,
    output logic [ DEVICE_ID_W-1:0] o_read_value,
    output logic [ DEVICE_ID_W-1:0] o_read_mask,
    output logic                    o_read_enable,
    output logic [      RATE_W-1:0] o_read_rate,
    output logic [     BURST_W-1:0] o_read_burst,
    output logic [     BURST_W-1:0] o_read_tokens,
    output logic [NUM_LIMITERS-1:0] o_throttled
);

  localparam int SUM_W = (RATE_W > BURST_W ? RATE_W : BURST_W) + 1;

  logic [NUM_LIMITERS-1:0]                  enable_r;
  logic [NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] value_r;
  logic [NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] mask_r;
  logic [NUM_LIMITERS-1:0][     RATE_W-1:0] rate_r;
  logic [NUM_LIMITERS-1:0][    BURST_W-1:0] burst_r;
  logic [NUM_LIMITERS-1:0][    BURST_W-1:0] tokens_r;
  logic [NUM_LIMITERS-1:0][    BURST_W-1:0] tokens_nxt;
  logic [NUM_LIMITERS-1:0]                  throttled_r;
  logic                                     cfg_fill_r;
  logic [   LIMITER_W-1:0]                  cfg_fill_index_r;

  logic [NUM_LIMITERS-1:0]                  match;
  logic [NUM_LIMITERS-1:0]                  match_upto;
  logic [NUM_LIMITERS-1:0]                  empty;
  logic [NUM_LIMITERS-1:0]                  take;
  logic [NUM_LIMITERS-1:0]                  refused;
  logic [NUM_LIMITERS-1:0]                  write_sel;
  logic [NUM_LIMITERS-1:0]                  read_sel;
  logic [NUM_LIMITERS-1:0]                  cfg_fill;
  logic [NUM_LIMITERS-1:0]                  clear;

  always_comb begin
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      write_sel[l] = i_write_index == LIMITER_W'(l);
      read_sel[l]  = i_read_index == LIMITER_W'(l);
      cfg_fill[l]  = cfg_fill_r && cfg_fill_index_r == LIMITER_W'(l);
    end
  end

  // match
  always_comb begin
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      match[l] = enable_r[l] && ((i_device ^ value_r[l]) & mask_r[l]) == '0;
    end
  end

  // lowest match, through a prefix OR in log steps
  always_comb begin
    match_upto = match;
    for (int span = 1; span < NUM_LIMITERS; span = span * 2) begin
      match_upto = match_upto | (match_upto << span);
    end
  end

  assign o_hit = match & ~(match_upto << 1);

  // decision
  // The zero test is made on every bucket before the select, so the check
  // stage selects one bit by the registered hit vector.
  always_comb begin
    for (int l = 0; l < NUM_LIMITERS; l++) empty[l] = tokens_r[l] == '0;
  end

  assign take = i_check_hit & ~empty & {NUM_LIMITERS{i_check_valid}};
  assign refused = i_check_hit & empty & {NUM_LIMITERS{i_check_valid}};
  assign o_refuse = refused != '0;

  // buckets
  // A LIMIT_CFG write fills its bucket one cycle after the write, so that a
  // doorbell paired in the write's cycle is decided on the old tokens.
  for (genvar l = 0; l < NUM_LIMITERS; l++) begin : g_bucket
    logic [BURST_W-1:0] left;
    logic [  SUM_W-1:0] raised;

    assign left   = tokens_r[l] - BURST_W'(take[l]);
    assign raised = SUM_W'(left) + SUM_W'(rate_r[l]);

    always_comb begin
      if (cfg_fill[l] || (i_fill && enable_r[l])) tokens_nxt[l] = burst_r[l];
      else if (i_tick && raised > SUM_W'(burst_r[l])) tokens_nxt[l] = burst_r[l];
      else if (i_tick) tokens_nxt[l] = raised[BURST_W-1:0];
      else tokens_nxt[l] = left;
    end
  end

  assign clear = i_write_clear & {NUM_LIMITERS{i_throttled_write}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= '0;
      value_r          <= '0;
      mask_r           <= '0;
      rate_r           <= '0;
      burst_r          <= '0;
      tokens_r         <= '0;
      throttled_r      <= '0;
      cfg_fill_r       <= 1'b0;
      cfg_fill_index_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LIMITERS; l++) begin
        if (i_match_write && write_sel[l]) begin
          value_r[l] <= i_write_value;
          mask_r[l]  <= i_write_mask;
        end
        if (i_cfg_write && write_sel[l]) begin
          enable_r[l] <= i_write_enable;
          rate_r[l]   <= i_write_rate;
          burst_r[l]  <= i_write_burst;
        end
      end
      tokens_r <= tokens_nxt;
      // a refusal wins over a clearing write in its cycle
      throttled_r <= refused | (throttled_r & ~clear);
      cfg_fill_r <= i_cfg_write;
      cfg_fill_index_r <= i_write_index;
    end
  end

  // read back
  always_comb begin
    o_read_value  = '0;
    o_read_mask   = '0;
    o_read_enable = 1'b0;
    o_read_rate   = '0;
    o_read_burst  = '0;
    o_read_tokens = '0;
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      o_read_value  = o_read_value | (value_r[l] & {DEVICE_ID_W{read_sel[l]}});
      o_read_mask   = o_read_mask | (mask_r[l] & {DEVICE_ID_W{read_sel[l]}});
      o_read_enable = o_read_enable | (enable_r[l] && read_sel[l]);
      o_read_rate   = o_read_rate | (rate_r[l] & {RATE_W{read_sel[l]}});
      o_read_burst  = o_read_burst | (burst_r[l] & {BURST_W{read_sel[l]}});
      o_read_tokens = o_read_tokens | (tokens_r[l] & {BURST_W{read_sel[l]}});
    end
  end

  assign o_throttled = throttled_r;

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

  assert property ($onehot0(o_hit))
  else $error("device %h hit two limiters", $sampled(i_device));

  assert property (i_check_valid |-> $onehot0(i_check_hit))
  else $error("doorbell checked against two limiters");

  assert property (o_refuse |-> $onehot(refused) && refused == i_check_hit)
  else $error("refusal not for the one hit limiter");

  for (genvar l = 0; l < NUM_LIMITERS; l++) begin : g_bucket_rules
    // only the cycle between a LIMIT_CFG write and its fill may hold more than the burst
    assert property (!cfg_fill[l] |-> tokens_r[l] <= burst_r[l])
    else $error("limiter %0d holds more tokens than its burst", l);

    assert property (empty[l] && !i_tick && !cfg_fill[l] && !(i_fill && enable_r[l]) |=> empty[l])
    else $error("empty bucket of limiter %0d gained tokens without a refill", l);

    assert property (take[l] && !i_tick && !cfg_fill[l] && !(i_fill && enable_r[l])
                     |=> tokens_r[l] == $past(
        tokens_r[l]
    ) - 1'b1)
    else $error("take from limiter %0d did not remove exactly one token", l);

    assert property (refused[l] |=> throttled_r[l])
    else $error("refusal by limiter %0d not recorded in THROTTLED", l);

    assert property (!throttled_r[l] && !refused[l] |=> !throttled_r[l])
    else $error("THROTTLED bit of limiter %0d set without a refusal", l);
  end
`endif

endmodule
