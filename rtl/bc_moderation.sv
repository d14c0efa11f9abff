module bc_moderation #(
    parameter int BANK = 0,
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int BANK_BITS = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_best_known [FILES_PER_BANK],
    input logic [FILES_PER_BANK-1:0] i_deliverable,

    input logic                i_upd_valid,
    input bc_pkg::row_update_t i_upd,
    input logic                i_mod_tick,

    input  logic                                      i_cfg_valid,
    input  bc_pkg::cfg_req_t                          i_cfg_req,
    output logic                                      o_cfg_done,
    output logic             [bc_pkg::APB_DATA_W-1:0] o_cfg_rdata,
    output logic                                      o_cfg_error,

    output logic [bc_pkg::ID_W-1:0] o_urgency[FILES_PER_BANK],
    output logic [FILES_PER_BANK-1:0] o_released,
    output logic o_timer_open,
    output logic o_counting
);

  import bc_pkg::*;

  // the stamp has one bit above the largest TIMER, so an elapsed count that
  // reaches 4096 is seen at a scan visit long before the stamp wraps
  localparam int STAMP_W = MOD_TIMER_W + 1;
  localparam logic [LOCAL_W-1:0] LAST_FILE = LOCAL_W'(FILES_PER_BANK - 1);

  typedef enum logic [1:0] {
    MOD_IDLE     = 2'd0,
    MOD_OPEN     = 2'd1,
    MOD_RELEASED = 2'd2
  } mod_state_e;

  typedef struct packed {
    logic [MOD_TIMER_W-1:0] timer;
    logic [MOD_COUNT_W-1:0] count;
    logic [ID_W-1:0] urgency;
  } mod_setting_t;

  mod_setting_t                      setting_r     [FILES_PER_BANK];
  mod_state_e                        state_r       [FILES_PER_BANK];
  logic         [   MOD_COUNT_W-1:0] count_r       [FILES_PER_BANK];
  logic         [       STAMP_W-1:0] stamp_r       [FILES_PER_BANK];
  logic                              cfg_done_r;
  logic         [    APB_DATA_W-1:0] cfg_rdata_r;
  logic         [FILES_PER_BANK-1:0] aged_r;
  logic         [FILES_PER_BANK-1:0] unmoderated;
  logic         [FILES_PER_BANK-1:0] timer_running;

  // row update, one cycle late to line up with the best it produced
  logic         [FILES_PER_BANK-1:0] upd_hit_r;
  logic         [   SET_COUNT_W-1:0] upd_sets_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_hit_r  <= '0;
      upd_sets_r <= '0;
    end else begin
      for (int f = 0; f < FILES_PER_BANK; f++) begin
        upd_hit_r[f] <= i_upd_valid && i_upd.local_file == LOCAL_W'(f);
      end
      upd_sets_r <= i_upd.sets;
    end
  end

  // tick count
  logic [STAMP_W-1:0] now_r;
  logic [STAMP_W-1:0] now_nxt;

  assign now_nxt = now_r + STAMP_W'(i_mod_tick);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_nxt;
  end

  // timer scanner
  // one file is read per cycle and its result is applied in the next. a window
  // that closes in between is idle when the result arrives and ignores it.
  logic [       LOCAL_W-1:0] scan_r;
  logic [FILES_PER_BANK-1:0] scan_onehot;
  logic [FILES_PER_BANK-1:0] check_onehot_r;
  logic [       STAMP_W-1:0] check_elapsed_r;
  logic [   MOD_TIMER_W-1:0] check_limit_r;
  logic                      check_aged_r;
  logic                      check_open_r;
  logic [       STAMP_W-1:0] scan_stamp;
  logic [   MOD_TIMER_W-1:0] scan_limit;
  logic                      scan_aged;
  logic                      scan_open;
  logic                      check_fire;
  logic                      check_age;

  always_comb begin
    scan_stamp = '0;
    scan_limit = '0;
    scan_aged  = 1'b0;
    scan_open  = 1'b0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      scan_onehot[f] = scan_r == LOCAL_W'(f);
      scan_stamp = scan_stamp | (stamp_r[f] & {STAMP_W{scan_onehot[f]}});
      scan_limit = scan_limit | (setting_r[f].timer & {MOD_TIMER_W{scan_onehot[f]}});
      scan_aged = scan_aged | (aged_r[f] && scan_onehot[f]);
      scan_open = scan_open | (state_r[f] != MOD_IDLE && scan_onehot[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
      check_onehot_r <= '0;
      check_elapsed_r <= '0;
      check_limit_r <= '0;
      check_aged_r <= 1'b0;
      check_open_r <= 1'b0;
    end else begin
      scan_r <= scan_r == LAST_FILE ? '0 : scan_r + 1'b1;
      check_onehot_r <= scan_onehot;
      check_elapsed_r <= now_r - scan_stamp;
      check_limit_r <= scan_limit;
      check_aged_r <= scan_aged;
      check_open_r <= scan_open;
    end
  end

  assign check_fire = check_open_r && check_limit_r != '0
      && (check_aged_r || check_elapsed_r >= STAMP_W'(check_limit_r));
  assign check_age = check_open_r && check_elapsed_r[STAMP_W-1];

  // configuration window
  logic                              cfg_valid_r;
  logic                              cfg_write_r;
  logic         [FILES_PER_BANK-1:0] cfg_onehot_r;
  mod_setting_t                      cfg_wdata_r;
  mod_setting_t                      cfg_read;
  logic         [        FILE_W-1:0] cfg_file;
  logic         [       LOCAL_W-1:0] cfg_local;

  assign cfg_file  = i_cfg_req.addr[2+:FILE_W];
  assign cfg_local = file_local(cfg_file, BANK_BITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r  <= 1'b0;
      cfg_write_r  <= 1'b0;
      cfg_onehot_r <= '0;
      cfg_wdata_r  <= '0;
    end else begin
      cfg_valid_r <= i_cfg_valid;
      cfg_write_r <= i_cfg_valid && i_cfg_req.write;
      for (int f = 0; f < FILES_PER_BANK; f++) begin
        cfg_onehot_r[f] <= i_cfg_valid && cfg_local == LOCAL_W'(f);
      end
      cfg_wdata_r.urgency <= i_cfg_req.wdata[MOD_URGENCY_LSB+:ID_W];
      cfg_wdata_r.count   <= i_cfg_req.wdata[MOD_COUNT_LSB+:MOD_COUNT_W];
      cfg_wdata_r.timer   <= i_cfg_req.wdata[MOD_TIMER_LSB+:MOD_TIMER_W];
    end
  end

  always_comb begin
    cfg_read = '0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      cfg_read = cfg_read | (setting_r[f] & {$bits(mod_setting_t) {cfg_onehot_r[f]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_done_r  <= 1'b0;
      cfg_rdata_r <= '0;
    end else begin
      cfg_done_r  <= cfg_valid_r;
      cfg_rdata_r <= '0;
      if (cfg_valid_r && !cfg_write_r) begin
        cfg_rdata_r[MOD_URGENCY_LSB+:ID_W] <= cfg_read.urgency;
        cfg_rdata_r[MOD_COUNT_LSB+:MOD_COUNT_W] <= cfg_read.count;
        cfg_rdata_r[MOD_TIMER_LSB+:MOD_TIMER_W] <= cfg_read.timer;
      end
    end
  end

  assign o_cfg_done  = cfg_done_r;
  assign o_cfg_rdata = cfg_rdata_r;

  // every field value is legal, and the range checks are made before the request arrives
  assign o_cfg_error = 1'b0;

  // the window takes only a few request and update fields
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg_req, i_upd};

  // limits of a write in flight
  // A file under a write is compared with both its old and its new limits in
  // the write cycle. The release by the new limits then reaches the line in
  // the same cycle as the new URGENCY, which would otherwise drop a line that
  // both settings keep asserted.
  logic cfg_unmoderated;
  logic cfg_count_on;

  assign cfg_unmoderated = cfg_wdata_r.count == '0 && cfg_wdata_r.timer == '0;
  assign cfg_count_on    = cfg_wdata_r.count != '0;

  // per-file window
  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_file
    mod_state_e                   state_nxt;
    logic       [  MOD_COUNT_W:0] count_sum;
    logic       [MOD_COUNT_W-1:0] count_nxt;
    logic                         count_hit;
    logic                         written;
    logic                         written_hit;
    logic                         limit_hit;
    logic                         timer_hit;
    logic                         opening;
    logic                         closing;

    assign unmoderated[f] = setting_r[f].count == '0 && setting_r[f].timer == '0;
    assign opening = state_r[f] == MOD_IDLE && i_best_known[f] && i_deliverable[f];
    assign closing = i_best_known[f] && !i_deliverable[f];

    // sets of the update that opens the window count too
    assign count_sum = {1'b0, state_r[f] == MOD_IDLE ? MOD_COUNT_W'(0) : count_r[f]}
        + {1'b0, upd_hit_r[f] ? MOD_COUNT_W'(upd_sets_r) : MOD_COUNT_W'(0)};
    assign count_nxt = count_sum[MOD_COUNT_W] ? '1 : count_sum[MOD_COUNT_W-1:0];
    assign count_hit = setting_r[f].count != '0 && count_nxt >= setting_r[f].count;
    assign timer_hit = check_fire && check_onehot_r[f];

    assign written = cfg_write_r && cfg_onehot_r[f];
    assign written_hit = cfg_unmoderated || cfg_count_on && count_nxt >= cfg_wdata_r.count;
    assign limit_hit = unmoderated[f] || count_hit || written && written_hit;

    always_comb begin
      state_nxt = state_r[f];
      if (closing) state_nxt = MOD_IDLE;
      else if (opening) state_nxt = limit_hit ? MOD_RELEASED : MOD_OPEN;
      else if (state_r[f] == MOD_OPEN && (limit_hit || timer_hit)) begin
        state_nxt = MOD_RELEASED;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        setting_r[f] <= '0;
        state_r[f] <= MOD_IDLE;
        count_r[f] <= '0;
        stamp_r[f] <= '0;
        aged_r[f] <= 1'b0;
      end else begin
        if (written) setting_r[f] <= cfg_wdata_r;
        state_r[f] <= state_nxt;
        count_r[f] <= state_nxt == MOD_IDLE ? '0 : count_nxt;

        // ticks in the opening cycle are not counted
        if (opening) stamp_r[f] <= now_nxt;
        if (closing || opening) aged_r[f] <= 1'b0;
        else if (state_r[f] != MOD_IDLE && check_age && check_onehot_r[f]) aged_r[f] <= 1'b1;
      end
    end

    assign o_urgency[f] = setting_r[f].urgency;
    assign o_released[f] = state_r[f] == MOD_RELEASED || unmoderated[f];
    // A window with a timer counts from its opening cycle, so the block is
    // never idle between the row update and the open state. The opening term
    // leaves out the limit compare to keep it off the path to o_timer_open. A
    // window that is released at once opens on a row update or during a
    // MODERATION write, and either keeps the block busy in that cycle anyway.
    assign timer_running[f] = (state_r[f] == MOD_OPEN || opening) && setting_r[f].timer != '0;
  end

  assign o_timer_open = |timer_running;

  // An update is counted one cycle after the row update that carries it, and
  // a count release changes the level only in the cycle after that.
  assign o_counting   = |upd_hit_r;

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

  // configuration requests
  // The bank is checked through a net, because a property that calls a
  // function with loops moves the whole design into a far slower simulation form.
  logic [BANK_W-1:0] cfg_bank;
  assign cfg_bank = file_bank(cfg_file, BANK_BITS);

  assert property (i_cfg_valid |-> cfg_bank == BANK_W'(BANK));
  assert property (i_cfg_valid |-> 32'(cfg_local) < FILES_PER_BANK);
  assert property (i_cfg_valid |=> !i_cfg_valid);
  assert property (i_cfg_valid |-> ##2 cfg_done_r);
  assert property (!cfg_done_r |-> cfg_rdata_r == '0);

  // scanner order, so each file is checked once every FILES_PER_BANK cycles
  assert property (32'(scan_r) < FILES_PER_BANK);
  assert property (scan_r == LAST_FILE |=> scan_r == '0);
  assert property (i_rst_n && scan_r != LAST_FILE |=> scan_r == $past(scan_r) + 1'b1);
  assert property ($onehot0(check_onehot_r));

  // per-file terms
  // The files of a bank are checked together over these vectors. One
  // assertion per file made the full-size harness too large for the fast
  // form of the simulator.
  logic         [FILES_PER_BANK-1:0] known;
  logic         [FILES_PER_BANK-1:0] idle;
  logic         [FILES_PER_BANK-1:0] open;
  logic         [FILES_PER_BANK-1:0] released;
  logic         [FILES_PER_BANK-1:0] count_clear;
  logic         [FILES_PER_BANK-1:0] count_on;
  logic         [FILES_PER_BANK-1:0] below_count;
  logic         [FILES_PER_BANK-1:0] limits_changed;
  logic         [FILES_PER_BANK-1:0] expired;
  logic         [FILES_PER_BANK-1:0] due;
  logic         [FILES_PER_BANK-1:0] release_due;
  mod_setting_t                      past_setting_r [FILES_PER_BANK];
  logic         [       STAMP_W-1:0] elapsed        [FILES_PER_BANK];

  // settings of the cycle before, for a change of limits
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      if (!i_rst_n) past_setting_r[f] <= '0;
      else past_setting_r[f] <= setting_r[f];
    end
  end

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      known[f] = i_best_known[f];
      idle[f] = state_r[f] == MOD_IDLE;
      open[f] = state_r[f] == MOD_OPEN;
      released[f] = state_r[f] == MOD_RELEASED;
      count_clear[f] = count_r[f] == '0 && !aged_r[f];
      count_on[f] = setting_r[f].count != '0;
      below_count[f] = count_r[f] < setting_r[f].count;
      limits_changed[f] = setting_r[f] != past_setting_r[f];
      elapsed[f] = now_r - stamp_r[f];
      expired[f] = open[f] && setting_r[f].timer != '0 && aged_r[f];
      due[f] = open[f] && setting_r[f].timer != '0 && elapsed[f] >= STAMP_W'(setting_r[f].timer);
    end
  end

  // a released file stays deliverable or goes back to held
  logic [FILES_PER_BANK-1:0] leaving;
  logic [FILES_PER_BANK-1:0] staying;
  logic [FILES_PER_BANK-1:0] opened;

  assign leaving = released & known & ~i_deliverable;
  assign staying = released & ~(known & ~i_deliverable);
  assign opened  = known & i_deliverable;

  assert property (leaving != '0 |=> ($past(leaving) & ~idle) == '0);
  assert property (staying != '0 |=> ($past(staying) & ~released) == '0);
  assert property (opened != '0 |=> ($past(opened) & idle) == '0);
  assert property ((idle & ~count_clear) == '0);

  // a window is released by a limit it reached, or because it has none
  assert property ((open & unmoderated & $past(unmoderated)) == '0);
  assert property ((open & count_on & ~limits_changed & ~below_count) == '0);

  // released with the settings that release it, also in the first cycle
  // after a write, so a new URGENCY never meets a stale held state
  assign release_due = ~idle & (unmoderated | count_on & ~below_count);

  assert property ((release_due & ~o_released) == '0);

  // timer release bounds
  // An expired window must close or see its limits change within
  // FILES_PER_BANK + 2 cycles. A window whose tick count has reached TIMER
  // waits up to FILES_PER_BANK - 1 cycles for its scan visit, and the check
  // stage and the state register add one cycle each, so it must close or see
  // its limits change from 1 to FILES_PER_BANK + 1 cycles later. The timer
  // bound of the line counts on these two cycles. Each file counts the cycles
  // since its oldest pending deadline, because a vector cannot carry the
  // window of a ##[m:n] property.
  localparam int EXPIRED_BOUND = FILES_PER_BANK + 2;
  localparam int DUE_BOUND = FILES_PER_BANK + 1;
  localparam int WAIT_W = $clog2(EXPIRED_BOUND + 2);

  logic [        WAIT_W-1:0] expired_wait_r[FILES_PER_BANK];
  logic [        WAIT_W-1:0] due_wait_r    [FILES_PER_BANK];
  logic [FILES_PER_BANK-1:0] settled;
  logic [FILES_PER_BANK-1:0] expired_late;
  logic [FILES_PER_BANK-1:0] due_late;

  assign settled = limits_changed | ~open;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      if (!i_rst_n || settled[f]) expired_wait_r[f] <= '0;
      else if (expired_wait_r[f] != '0 || expired[f]) expired_wait_r[f] <= expired_wait_r[f] + 1'b1;

      if (!i_rst_n) due_wait_r[f] <= '0;
      else if (due_wait_r[f] != '0 && !settled[f]) due_wait_r[f] <= due_wait_r[f] + 1'b1;
      else due_wait_r[f] <= WAIT_W'(due[f]);
    end
  end

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      expired_late[f] = !settled[f] && 32'(expired_wait_r[f]) == EXPIRED_BOUND;
      due_late[f] = !settled[f] && 32'(due_wait_r[f]) == DUE_BOUND;
    end
  end

  assert property (expired_late == '0);
  assert property (due_late == '0);
`endif

endmodule
