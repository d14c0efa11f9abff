module bc_gateway
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    parameter int NUM_CORE_SETS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_WIRED-1:0] i_wired,

    input  logic                      i_cfg_valid,
    input  cfg_req_t                  i_cfg_req,
    output logic                      o_cfg_done,
    output logic     [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                      o_cfg_error,

    output logic       o_steer_valid,
    output wired_msg_t o_steer_msg,
    input  logic       i_steer_ready,
    input  logic       i_steered_valid,
    input  wired_msg_t i_steered_msg,
    output logic       o_steered_ready,

    output logic [SLOT_W-1:0] o_lookup_slot,
    input  logic [FILE_W-1:0] i_lookup_file,

    output logic      o_req_valid,
    output bank_req_t o_req,
    input  logic      i_req_ready,

    input logic              i_complete_valid,
    input logic [FILE_W-1:0] i_complete_file,
    input logic [  ID_W-1:0] i_complete_id,

    output logic o_drop,
    output logic o_idle,
    output logic o_active
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SOURCE_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1;
  localparam int MSG_DEPTH = 4;
  localparam int MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam int REQ_DEPTH = 2;
  localparam int MSG_W = $bits(wired_msg_t);
  localparam int REQ_W = $bits(bank_req_t);

  // route table
  route_t                 route        [NUM_WIRED];
  logic   [NUM_WIRED-1:0] write_source;
  logic   [NUM_WIRED-1:0] enable;
  logic   [NUM_WIRED-1:0] invert;
  logic   [NUM_WIRED-1:0] edge_mode;
  logic   [NUM_WIRED-1:0] level_mode;

  bc_gateway_route #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_WIRED     (NUM_WIRED),
      .NUM_CORE_SETS (NUM_CORE_SETS)
  ) u_route (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_valid   (i_cfg_valid),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_done    (o_cfg_done),
      .o_cfg_rdata   (o_cfg_rdata),
      .o_cfg_error   (o_cfg_error),
      .o_route       (route),
      .o_write_source(write_source)
  );

  always_comb begin
    for (int s = 0; s < NUM_WIRED; s++) begin
      enable[s] = route[s].enable;
      invert[s] = route[s].invert;
      edge_mode[s] = route[s].enable && !route[s].level;
      level_mode[s] = route[s].enable && route[s].level;
    end
  end

  // synchronizers
  logic [NUM_WIRED-1:0] wired_sync;
  logic [NUM_WIRED-1:0] held;
  logic [NUM_WIRED-1:0] held_sync;
  // arm_r is the asynchronous clear of the capture cells and is also read by
  // the source logic on purpose.
  /* verilator lint_off SYNCASYNCNET */
  logic [NUM_WIRED-1:0] arm_r;
  /* verilator lint_on SYNCASYNCNET */

  bc_sync #(
      .WIDTH (NUM_WIRED),
      .STAGES(2)
  ) u_wired_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_wired),
      .o_q    (wired_sync)
  );

  // edge capture
  // INVERT moves the cell clock at an i_clk edge. It may change only while the
  // source is disabled, when arm_r holds the cell clear, and arm_r rises one
  // cycle after the table enables the source.
  bc_edge_catch #(
      .WIDTH(NUM_WIRED)
  ) u_edge_catch (
      .i_trigger(i_wired ^ invert),
      .i_arm    (arm_r),
      .o_held   (held)
  );

  bc_sync #(
      .WIDTH (NUM_WIRED),
      .STAGES(2)
  ) u_held_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (held),
      .o_q    (held_sync)
  );

  // source state
  logic [NUM_WIRED-1:0] take;
  logic [NUM_WIRED-1:0] arm_nxt;
  logic [NUM_WIRED-1:0] edge_request_r;
  logic [NUM_WIRED-1:0] edge_request_nxt;
  logic [NUM_WIRED-1:0] level_request;
  logic [NUM_WIRED-1:0] request;
  logic [NUM_WIRED-1:0] grant;
  logic                 grant_valid;
  logic [  WIRED_W-1:0] grant_index;
  logic [NUM_WIRED-1:0] in_flight_r;
  logic [NUM_WIRED-1:0] in_flight_nxt;
  logic [NUM_WIRED-1:0] ended_r;
  logic [NUM_WIRED-1:0] finish;
  logic [NUM_WIRED-1:0] outstanding_set;
  logic [NUM_WIRED-1:0] outstanding_r;
  logic [NUM_WIRED-1:0] outstanding_nxt;
  logic [NUM_WIRED-1:0] matchable_r;
  logic [   FILE_W-1:0] outstanding_file_r[NUM_WIRED];
  logic [NUM_WIRED-1:0] complete_hit_r;
  logic                 steered_drop;
  logic [   FILE_W-1:0] sent_file;

  // A held edge is taken only into a free request flop. It stays in the cell
  // otherwise, and edges that arrive meanwhile merge with it.
  assign take = edge_mode & arm_r & held_sync & ~edge_request_r;

  // The cell stays cleared after a take until the synchronizer shows it empty,
  // so the same edge is never taken twice.
  assign arm_nxt = edge_mode & ~take & (arm_r | ~held_sync);
  assign edge_request_nxt = edge_mode & (take | (edge_request_r & ~grant));

  assign level_request = level_mode & (wired_sync ^ invert) & ~in_flight_r & ~outstanding_r;
  assign request = edge_request_r | level_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r          <= '0;
      edge_request_r <= '0;
    end else begin
      arm_r          <= arm_nxt;
      edge_request_r <= edge_request_nxt;
    end
  end

  // level messages
  // A ROUTE write while a level message is on its way ends that message, so it
  // does not become outstanding when it is sent. Only a new level grant clears
  // the mark, because after a switch to edge mode the source can be granted
  // while its old level message still waits.
  assign in_flight_nxt   = (grant & level_mode) | (in_flight_r & ~finish);
  assign outstanding_nxt = outstanding_set | (outstanding_r & ~write_source & ~complete_hit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r   <= '0;
      ended_r       <= '0;
      outstanding_r <= '0;
      matchable_r   <= '0;
    end else begin
      in_flight_r <= in_flight_nxt;
      ended_r <= ~(grant & level_mode) & (ended_r | write_source);
      outstanding_r <= outstanding_nxt;
      matchable_r <= (outstanding_set & {NUM_WIRED{!steered_drop}}) | (matchable_r & ~outstanding_set);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WIRED; s++) begin
      if (outstanding_set[s]) outstanding_file_r[s] <= sent_file;
    end
  end

  // completion match
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_hit_r <= '0;
    end else begin
      for (int s = 0; s < NUM_WIRED; s++) begin
        complete_hit_r[s] <= i_complete_valid && outstanding_r[s] && matchable_r[s]
            && outstanding_file_r[s] == i_complete_file && route[s].id == i_complete_id;
      end
    end
  end

  // arbiter
  // Grants are limited by credits for the route stage and the message queue,
  // so no ready signal reaches back into the arbiter.
  logic [MSG_COUNT_W-1:0] msg_count_r;

  bc_wired_arbiter #(
      .NUM_WIRED(NUM_WIRED)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(request),
      .i_enable (msg_count_r != MSG_COUNT_W'(MSG_DEPTH)),
      .o_valid  (grant_valid),
      .o_index  (grant_index),
      .o_grant  (grant)
  );

  // route stage
  logic                     route_valid_r;
  logic       [WIRED_W-1:0] route_source_r;
  logic                     route_level_r;
  route_t                   route_entry;
  logic                     route_discard;
  logic                     msg_push;
  wired_msg_t               msg_new;
  logic                     msg_pop;
  logic                     msg_empty;
  logic                     msg_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) route_valid_r <= 1'b0;
    else route_valid_r <= grant_valid;
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      route_source_r <= grant_index;
      route_level_r  <= |(grant & level_mode);
    end
  end

  assign route_entry = route[route_source_r[SOURCE_W-1:0]];
  assign route_discard = route_valid_r && !route_entry.enable;
  assign msg_push = route_valid_r && route_entry.enable;

  always_comb begin
    msg_new = '0;
    msg_new.source = route_source_r;
    msg_new.level = route_level_r;
    msg_new.steer = route_entry.steer;
    msg_new.core_set = route_entry.core_set;
    msg_new.slot_in_core = route_entry.slot;
    msg_new.file = route_entry.file;
    msg_new.id = route_entry.id;
  end

  bc_reg_fifo #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(MSG_W)
  ) u_msg_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (msg_push),
      .i_push_data(msg_new),
      .o_full     (msg_full),
      .i_pop      (msg_pop),
      .o_pop_data (o_steer_msg),
      .o_empty    (msg_empty)
  );

  assign o_steer_valid = !msg_empty;
  assign msg_pop = o_steer_valid && i_steer_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_count_r <= '0;
    end else begin
      msg_count_r <= msg_count_r + MSG_COUNT_W'(grant_valid) - MSG_COUNT_W'(route_discard)
          - MSG_COUNT_W'(msg_pop);
    end
  end

  // bank request stage
  logic                     steered_take;
  logic                     req_push;
  bank_req_t                req_new;
  logic                     req_full;
  logic                     req_empty;
  logic                     drop_r;
  logic      [SOURCE_W-1:0] sent_source;
  logic                     quiet;

  assign o_lookup_slot = SLOT_W'(int'(i_steered_msg.core) * FILES_PER_CORE
      + int'(i_steered_msg.slot_in_core));
  assign sent_file = i_steered_msg.steer ? i_lookup_file : i_steered_msg.file;
  assign steered_drop = i_steered_msg.steer && i_steered_msg.no_member;

  assign o_steered_ready = !req_full;
  assign steered_take = i_steered_valid && !req_full;
  assign req_push = steered_take && !steered_drop;

  always_comb begin
    req_new = '0;
    req_new.bank = file_bank(sent_file, BANK_BITS);
    req_new.op.kind = OP_SET;
    req_new.op.local_file = file_local(sent_file, BANK_BITS);
    req_new.op.word = i_steered_msg.id[BIT_W+:WORD_W];
    req_new.op.data = DATA_W'(1) << i_steered_msg.id[BIT_W-1:0];
    req_new.op.reg_sel = FREG_THRESHOLD;
    req_new.op.sets = SET_COUNT_W'(1);
    req_new.op.from_reg = 1'b0;
  end

  bc_reg_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH(REQ_W)
  ) u_req_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (req_push),
      .i_push_data(req_new),
      .o_full     (req_full),
      .i_pop      (o_req_valid && i_req_ready),
      .o_pop_data (o_req),
      .o_empty    (req_empty)
  );

  assign o_req_valid = !req_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_r <= 1'b0;
    else drop_r <= steered_take && steered_drop;
  end

  assign o_drop = drop_r;

  // A level message finishes when it is sent or dropped, or discarded at the
  // route stage because its source was disabled.
  assign sent_source = i_steered_msg.source[SOURCE_W-1:0];

  always_comb begin
    finish = '0;
    outstanding_set = '0;
    if (route_discard && route_level_r) finish[route_source_r[SOURCE_W-1:0]] = 1'b1;
    if (steered_take && i_steered_msg.level) begin
      finish[sent_source] = 1'b1;
      outstanding_set[sent_source] = !ended_r[sent_source] && !write_source[sent_source];
    end
  end

  // status
  // The quiet term takes only synchronized flops. o_active adds the pins and
  // the capture cells, so a change still inside the synchronizers when the
  // clock stops keeps o_active high.
  assign quiet = request == '0 && held_sync == '0 && (edge_mode & ~arm_r) == '0
      && in_flight_r == '0 && msg_count_r == '0 && req_empty && complete_hit_r == '0;

  assign o_idle = quiet;
  assign o_active = !quiet || ((i_wired ^ wired_sync) & enable) != '0 || held != '0;

  logic unused_fields;
  assign unused_fields = ^{i_steered_msg.core_set, i_steered_msg.source, route_entry.level,
                           route_entry.invert};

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

  assert property (o_steer_valid && !i_steer_ready |=> o_steer_valid && $stable(o_steer_msg))
  else $error("wired message dropped or changed while steering waits");

  assert property (o_req_valid && !i_req_ready |=> o_req_valid && $stable(o_req))
  else $error("wired push request dropped or changed while waiting");

  assert property (o_req_valid |-> o_req.op.kind == OP_SET && $onehot(
      o_req.op.data
  ) && o_req.op.sets == SET_COUNT_W'(1) && !o_req.op.from_reg && int'(o_req.bank) < NUM_BANKS)
  else $error("wired push is not a single set");

  assert property (i_steered_valid |-> int'(i_steered_msg.source) < NUM_WIRED
                   && (i_steered_msg.steer || !i_steered_msg.no_member))
  else $error("steering returned a bad message");

  // every grant yields exactly one message or one discard
  int queued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queued <= 0;
    else queued <= queued + int'(msg_push) - int'(msg_pop);
  end

  assert property (int'(msg_count_r) == int'(route_valid_r) + queued
                   && int'(msg_count_r) <= MSG_DEPTH)
  else $error("wired credits out of step with the grants");

  assert property (msg_push |-> !msg_full)
  else $error("wired message queue overrun");

  assert property ((grant & ~request) == '0 && (grant & level_mode & in_flight_r) == '0)
  else $error("wired source granted without a request");

  // no held edge lost
  assert property ((arm_r & ~arm_nxt & edge_mode & ~take) == '0)
  else $error("capture cell cleared without taking its edge");

  assert property ((edge_request_r & edge_mode & ~edge_request_nxt & ~grant) == '0)
  else $error("edge request dropped before its grant");

  // outstanding only from a sent level message
  assert property ((outstanding_nxt & ~outstanding_r & ~outstanding_set) == '0)
  else $error("level source outstanding without a sent message");

  assert property (outstanding_set != '0 |-> steered_take && i_steered_msg.level && $onehot(
      outstanding_set
  ))
  else $error("outstanding set by a message that was not sent");

  assert property ((outstanding_r & in_flight_r) == '0)
  else $error("level source both outstanding and on its way");

  assert property ((outstanding_r & ~level_mode) == '0)
  else $error("outstanding message kept across a ROUTE write");
`endif

endmodule
