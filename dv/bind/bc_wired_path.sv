module bc_wired_path
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    localparam int SOURCE_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_WIRED-1:0] i_wired,

    input route_t                 route        [NUM_WIRED],
    input logic   [NUM_WIRED-1:0] write_source,
    input logic   [NUM_WIRED-1:0] held,
    input logic   [NUM_WIRED-1:0] request,
    input logic                   grant_valid,
    input logic   [  WIRED_W-1:0] grant_index,
    input logic                   gateway_idle,
    input logic                   steering_idle,

    input logic                    msg_push,
    input wired_msg_t              msg_new,
    input logic                    steered_take,
    input wired_msg_t              steered_msg,
    input logic       [SLOT_W-1:0] lookup_slot,

    input logic      req_valid,
    input logic      req_ready,
    input bank_req_t req,

    input logic [SOURCE_W-1:0] i_free_source,
    input logic                i_free_pick
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int FOLD_W = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam int SETTLE = 4;
  localparam int LATENCY = 12;
  localparam int COUNT_W = $clog2(LATENCY + 2);
  localparam int PATH_W = 4;

  // watched source
  // A proof watches a free constant source. A test watches the source of the
  // first grant after reset.
  logic                watch_known;
  logic [SOURCE_W-1:0] watch;

`ifdef FORMAL
  assign watch_known = 1'b1;
  assign watch       = i_free_source;
`else
  logic                watch_known_r;
  logic [SOURCE_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_known_r <= 1'b0;
      watch_r       <= '0;
    end else if (!watch_known_r && grant_valid) begin
      watch_known_r <= 1'b1;
      watch_r       <= grant_index[SOURCE_W-1:0];
    end
  end

  assign watch_known = watch_known_r;
  assign watch       = watch_r;
`endif

  route_t entry;
  logic   trigger;
  logic   others_request;
  logic   req_hs;

  assign entry          = route[watch];
  assign trigger        = i_wired[watch] ^ entry.invert;
  assign others_request = (request & ~(NUM_WIRED'(1) << watch)) != '0;
  assign req_hs         = req_valid && req_ready;

  // cycles since the last route write
  logic [$clog2(SETTLE+1)-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !watch_known || write_source[watch]) settle_r <= SETTLE;
    else if (settle_r != '0) settle_r <= settle_r - 1'b1;
  end

  // latency of a fixed-file edge message
  // The count starts at a rise of the trigger that finds the gateway and
  // steering empty in its own cycle and the one before, and the source
  // holding no edge. It is dropped when another source requests, the bank
  // queue holds back or the entry is written. The quiet cycle before the rise
  // keeps out a cell rearmed in the cycle of the rise, which the proof's
  // cell model, with the clear and the edge in one step, may miss.
  logic               trigger_last_r;
  logic               held_last_r;
  logic               quiet_last_r;
  logic               rise;
  logic               start;
  logic               spoiled;
  logic               timing_r;
  logic [COUNT_W-1:0] count_r;
  logic [ BANK_W-1:0] expect_bank;
  logic               request_ok;

  assign rise = trigger && !trigger_last_r;
  assign start = watch_known && rise && settle_r == '0 && !write_source[watch] && entry.enable
      && !entry.level && !entry.steer && gateway_idle && steering_idle && quiet_last_r
      && !held_last_r
      && !others_request && !(req_valid && !req_ready);
  assign spoiled = others_request || (req_valid && !req_ready) || write_source[watch];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_last_r <= 1'b1;
      held_last_r    <= 1'b1;
      quiet_last_r   <= 1'b0;
      timing_r       <= 1'b0;
      count_r        <= '0;
    end else begin
      trigger_last_r <= trigger;
      held_last_r    <= held[watch];
      quiet_last_r   <= gateway_idle && steering_idle;
      if (start) begin
        timing_r <= 1'b1;
        count_r  <= COUNT_W'(1);
      end else if (timing_r && (spoiled || req_hs)) begin
        timing_r <= 1'b0;
      end else if (timing_r && 32'(count_r) <= LATENCY) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  always_comb begin
    expect_bank = '0;
    if (BANK_BITS > 0) begin
      for (int b = 0; b < FILE_W; b++) expect_bank[b%FOLD_W] ^= entry.file[b];
    end
  end

  assign request_ok = req.bank == expect_bank && req.op.kind == OP_SET
      && req.op.local_file == LOCAL_W'(entry.file >> BANK_BITS)
      && req.op.word == entry.id[BIT_W+:WORD_W]
      && req.op.data == DATA_W'(1) << entry.id[BIT_W-1:0];

  // messages between the route stage and the bank request stage
  // One message, picked freely as it leaves the route stage, is followed
  // through the message queue and steering by the number of messages ahead
  // of it.
  logic       [PATH_W-1:0] path_r;
  logic       [PATH_W-1:0] ahead_r;
  logic                    follow_r;
  wired_msg_t              picked_r;
  logic                    pick;
  logic                    arrive;

  assign pick   = msg_push && i_free_pick && !follow_r;
  assign arrive = follow_r && steered_take && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_r   <= '0;
      ahead_r  <= '0;
      follow_r <= 1'b0;
      picked_r <= '0;
    end else begin
      path_r <= path_r + PATH_W'(msg_push) - PATH_W'(steered_take);
      if (pick) begin
        follow_r <= 1'b1;
        picked_r <= msg_new;
        ahead_r  <= path_r - PATH_W'(steered_take);
      end else if (arrive) begin
        follow_r <= 1'b0;
      end else if (follow_r && steered_take) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // properties
  logic latency_met;
  logic path_whole;

  // a quiet fixed-file edge message enters its bank queue within 12 cycles,
  // as a set of the entry's identity in the entry's file
  assign latency_met = !(timing_r && ((!req_hs && 32'(count_r) > LATENCY)
      || (req_hs && !spoiled && !request_ok)));

  // a message leaves steering with the fields that it took at the route
  // stage, and looks up the slot of its picked core
  assign path_whole = !(arrive && (steered_msg.source != picked_r.source
      || steered_msg.level != picked_r.level || steered_msg.steer != picked_r.steer
      || steered_msg.id != picked_r.id
      || (picked_r.steer ? steered_msg.core_set != picked_r.core_set
                           || steered_msg.slot_in_core != picked_r.slot_in_core
                           || (!steered_msg.no_member && 32'(lookup_slot)
                               != int'(steered_msg.core) * FILES_PER_CORE
                               + int'(steered_msg.slot_in_core))
                         : steered_msg.file != picked_r.file)));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
`ifdef PROOF_LATENCY
      latency_check : assert (latency_met);
`endif
`ifdef PROOF_PATH
      path_check : assert (path_whole);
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

  // latency and path
  latency_check :
  assert property (latency_met)
  else
    $error("wired source %0d: no bank request within %0d cycles, or not its set", watch, LATENCY);

  path_check :
  assert property (path_whole)
  else $error("wired message of source %0d changed on its way to the bank", picked_r.source);
`endif

endmodule

`ifndef FORMAL
bind bc_top bc_wired_path #(
    .NUM_CORES     (NUM_CORES),
    .FILES_PER_CORE(FILES_PER_CORE),
    .NUM_BANKS     (NUM_BANKS),
    .NUM_WIRED     (NUM_WIRED)
) u_wired_path (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wired      (i_wired),
    .route        (u_gateway.route),
    .write_source (u_gateway.write_source),
    .held         (u_gateway.held),
    .request      (u_gateway.request),
    .grant_valid  (u_gateway.grant_valid),
    .grant_index  (u_gateway.grant_index),
    .gateway_idle (gateway_idle),
    .steering_idle(steering_idle),
    .msg_push     (u_gateway.msg_push),
    .msg_new      (u_gateway.msg_new),
    .steered_take (u_gateway.steered_take),
    .steered_msg  (steered_msg),
    .lookup_slot  (wired_lookup_slot),
    .req_valid    (req_valid[SOURCE_WIRED]),
    .req_ready    (req_ready[SOURCE_WIRED]),
    .req          (req[SOURCE_WIRED]),
    .i_free_source('0),
    .i_free_pick  (1'b1)
);
`endif
