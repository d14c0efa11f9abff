module bc_rate_limit_checker #(
    parameter  int NUM_LIMITERS = 32,
    parameter  int DEVICE_ID_W  = 16,
    parameter  int RATE_W       = 8,
    parameter  int BURST_W      = 10,
    localparam int LIMITER_W    = $clog2(NUM_LIMITERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ DEVICE_ID_W-1:0] i_device,
    input logic [NUM_LIMITERS-1:0] hit,
    input logic                    i_check_valid,
    input logic [NUM_LIMITERS-1:0] i_check_hit,
    input logic                    refuse,
    input logic                    i_tick,
    input logic                    i_fill,

    input logic                    i_match_write,
    input logic                    i_cfg_write,
    input logic                    i_throttled_write,
    input logic [   LIMITER_W-1:0] i_write_index,
    input logic [ DEVICE_ID_W-1:0] i_write_value,
    input logic [ DEVICE_ID_W-1:0] i_write_mask,
    input logic                    i_write_enable,
    input logic [      RATE_W-1:0] i_write_rate,
    input logic [     BURST_W-1:0] i_write_burst,
    input logic [NUM_LIMITERS-1:0] i_write_clear,

    input logic [   LIMITER_W-1:0] i_read_index,
    input logic [ DEVICE_ID_W-1:0] read_value,
    input logic [ DEVICE_ID_W-1:0] read_mask,
    input logic                    read_enable,
    input logic [      RATE_W-1:0] read_rate,
    input logic [     BURST_W-1:0] read_burst,
    input logic [     BURST_W-1:0] read_tokens,
    input logic [NUM_LIMITERS-1:0] throttled,

    input logic [NUM_LIMITERS-1:0][BURST_W-1:0] tokens,

    // runs of the bucket bound that start in this cycle, one bit per limiter
    input logic [NUM_LIMITERS-1:0] i_start
);

  // The passes of a run grow without bound, so the bucket bound keeps the
  // margin of the allowance over the passes instead, capped at one more than
  // the largest burst. The cap only makes the check stricter.
  localparam int CAP = 2 ** BURST_W;
  localparam int SLACK_W = BURST_W + 1;

  // shadow table, from the writes
  logic [NUM_LIMITERS-1:0]                  enable_r;
  logic [NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] value_r;
  logic [NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] mask_r;
  logic [NUM_LIMITERS-1:0][     RATE_W-1:0] rate_r;
  logic [NUM_LIMITERS-1:0][    BURST_W-1:0] burst_r;
  logic [NUM_LIMITERS-1:0]                  match_written;
  logic [NUM_LIMITERS-1:0]                  cfg_written;

  always_comb begin
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      match_written[l] = i_match_write && int'(i_write_index) == l;
      cfg_written[l]   = i_cfg_write && int'(i_write_index) == l;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      value_r  <= '0;
      mask_r   <= '0;
      rate_r   <= '0;
      burst_r  <= '0;
    end else begin
      for (int l = 0; l < NUM_LIMITERS; l++) begin
        if (match_written[l]) begin
          value_r[l] <= i_write_value;
          mask_r[l]  <= i_write_mask;
        end
        if (cfg_written[l]) begin
          enable_r[l] <= i_write_enable;
          rate_r[l]   <= i_write_rate;
          burst_r[l]  <= i_write_burst;
        end
      end
    end
  end

  // expected hit, highest limiter first so that the lowest match stays
  logic [NUM_LIMITERS-1:0] expected_hit;

  always_comb begin
    expected_hit = '0;
    for (int l = NUM_LIMITERS - 1; l >= 0; l--) begin
      if (enable_r[l] && (i_device & mask_r[l]) == (value_r[l] & mask_r[l])) begin
        expected_hit = NUM_LIMITERS'(1) << l;
      end
    end
  end

  // reference buckets and THROTTLED bits
  logic [NUM_LIMITERS-1:0][BURST_W-1:0] bucket_r;
  logic [NUM_LIMITERS-1:0][BURST_W-1:0] bucket_nxt;
  logic [NUM_LIMITERS-1:0]              throttled_r;
  logic [NUM_LIMITERS-1:0]              fill_due_r;
  logic [NUM_LIMITERS-1:0]              held;
  logic [NUM_LIMITERS-1:0]              checked;
  logic                                 expected_refuse;

  always_comb begin
    int level;
    expected_refuse = 1'b0;
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      held[l] = bucket_r[l] != '0;
      checked[l] = i_check_valid && i_check_hit[l];
      if (checked[l] && !held[l]) expected_refuse = 1'b1;

      level = int'(bucket_r[l]) - int'(checked[l] && held[l]);
      if (i_tick) level = level + int'(rate_r[l]);
      if (i_tick && level > int'(burst_r[l])) level = int'(burst_r[l]);
      if (fill_due_r[l] || (i_fill && enable_r[l])) level = int'(burst_r[l]);
      bucket_nxt[l] = BURST_W'(level);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_r <= '0;
      throttled_r <= '0;
      fill_due_r <= '0;
    end else begin
      bucket_r <= bucket_nxt;
      for (int l = 0; l < NUM_LIMITERS; l++) begin
        if (checked[l] && !held[l]) throttled_r[l] <= 1'b1;
        else if (i_throttled_write && i_write_clear[l]) throttled_r[l] <= 1'b0;
      end
      fill_due_r <= cfg_written;
    end
  end

  // bucket bound
  // A run of a limiter ends with a LIMIT_CFG write to it or a fill of it, and
  // none starts in the cycle after such a write, whose fill is still due.
  logic [NUM_LIMITERS-1:0]              open_r;
  logic [NUM_LIMITERS-1:0][SLACK_W-1:0] slack_r;
  logic [NUM_LIMITERS-1:0]              open_nxt;
  logic [NUM_LIMITERS-1:0][SLACK_W-1:0] slack_nxt;
  logic [NUM_LIMITERS-1:0]              in_bound;

  always_comb begin
    int   base;
    int   allowance;
    int   margin;
    logic running;
    logic passed;
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      base = int'(open_r[l] ? slack_r[l] : tokens[l]);
      if (open_r[l] && i_start[l] && int'(tokens[l]) < base) base = int'(tokens[l]);
      allowance = base + (i_tick ? int'(rate_r[l]) : 0);
      passed = i_check_valid && i_check_hit[l] && !refuse;
      running = !fill_due_r[l] && (open_r[l] || i_start[l]);
      in_bound[l] = !running || int'(passed) <= allowance;

      margin = allowance - int'(passed);
      if (margin < 0) margin = 0;
      if (margin > CAP) margin = CAP;
      slack_nxt[l] = SLACK_W'(margin);
      open_nxt[l]  = running && !cfg_written[l] && !(i_fill && enable_r[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      slack_r <= '0;
    end else begin
      open_r  <= open_nxt;
      slack_r <= slack_nxt;
    end
  end

  // configuration writes
  // The fill after a LIMIT_CFG write is checked one cycle later, against the
  // burst that the write gave.
  logic [NUM_LIMITERS-1:0]              filled_r;
  logic [NUM_LIMITERS-1:0][BURST_W-1:0] fill_burst_r;
  logic [NUM_LIMITERS-1:0]              changed_r;
  logic [NUM_LIMITERS-1:0]              write_rule;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
      fill_burst_r <= '0;
      changed_r <= '0;
    end else begin
      filled_r <= fill_due_r;
      fill_burst_r <= burst_r;
      changed_r <= match_written | cfg_written;
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      write_rule[l] = !(fill_due_r[l] && checked[l] && refuse == held[l])
          && !(filled_r[l] && tokens[l] != fill_burst_r[l])
          && !((changed_r[l] || match_written[l] || cfg_written[l])
               && hit[l] != expected_hit[l]);
    end
  end

  // read back at the read index
  logic read_match;

  always_comb begin
    read_match = 1'b1;
    for (int l = 0; l < NUM_LIMITERS; l++) begin
      if (int'(i_read_index) == l) begin
        read_match = read_value == value_r[l] && read_mask == mask_r[l]
            && read_enable == enable_r[l] && read_rate == rate_r[l] && read_burst == burst_r[l]
            && read_tokens == bucket_r[l];
      end
    end
  end

  logic bucket_bound;
  logic token_pass;
  logic match_choice;
  logic config_write;
  logic bucket_model;

  assign bucket_bound = in_bound == '1;
  assign token_pass = !(refuse && (checked & held) != '0);
  assign match_choice = hit == expected_hit;
  assign config_write = write_rule == '1;
  assign bucket_model = tokens == bucket_r && refuse == expected_refuse
      && throttled == throttled_r && read_match;

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
`ifdef PROOF_BUCKET_BOUND
      bucket_bound_check : assert (bucket_bound);
`endif
`ifdef PROOF_TOKEN_PASS
      token_pass_check : assert (token_pass);
`endif
`ifdef PROOF_FIRST_MATCH
      first_match_check : assert (match_choice);
`endif
`ifdef PROOF_CONFIG_WRITE
      config_write_check : assert (config_write);
`endif
`ifdef PROOF_BUCKET_MODEL
      bucket_model_check : assert (bucket_model);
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

  // limiter rules
  bucket_bound_check :
  assert property (bucket_bound)
  else
    $error(
        "limiter passed more doorbells than its tokens and refills allow: %b", $sampled(~in_bound)
    );

  token_pass_check :
  assert property (token_pass)
  else $error("doorbell refused while its limiter held a token");

  first_match_check :
  assert property (match_choice)
  else
    $error(
        "device %h hit %b, expected %b", $sampled(i_device), $sampled(hit), $sampled(expected_hit)
    );

  config_write_check :
  assert property (config_write)
  else $error("limiter configuration write applied out of turn: %b", $sampled(~write_rule));

  bucket_model_check :
  assert property (bucket_model)
  else $error("limiter tokens, refusal, THROTTLED or read back differ from the reference");
`endif

endmodule

// A test starts a run in every cycle, which checks every run at once.
`ifndef FORMAL
bind bc_rate_limit bc_rate_limit_checker #(
    .NUM_LIMITERS(NUM_LIMITERS),
    .DEVICE_ID_W (DEVICE_ID_W),
    .RATE_W      (RATE_W),
    .BURST_W     (BURST_W)
) u_rate_limit_checker (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_device         (i_device),
    .hit              (o_hit),
    .i_check_valid    (i_check_valid),
    .i_check_hit      (i_check_hit),
    .refuse           (o_refuse),
    .i_tick           (i_tick),
    .i_fill           (i_fill),
    .i_match_write    (i_match_write),
    .i_cfg_write      (i_cfg_write),
    .i_throttled_write(i_throttled_write),
    .i_write_index    (i_write_index),
    .i_write_value    (i_write_value),
    .i_write_mask     (i_write_mask),
    .i_write_enable   (i_write_enable),
    .i_write_rate     (i_write_rate),
    .i_write_burst    (i_write_burst),
    .i_write_clear    (i_write_clear),
    .i_read_index     (i_read_index),
    .read_value       (o_read_value),
    .read_mask        (o_read_mask),
    .read_enable      (o_read_enable),
    .read_rate        (o_read_rate),
    .read_burst       (o_read_burst),
    .read_tokens      (o_read_tokens),
    .throttled        (o_throttled),
    .tokens           (tokens_r),
    .i_start          ('1)
);
`endif
