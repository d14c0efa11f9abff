module bc_formal_gateway
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter int FILES_PER_CORE = 2,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    parameter int NUM_WIRED = 4,
    parameter int NUM_CORE_SETS = 2,
    localparam int SOURCE_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1
) (
    input logic i_clk,
    input logic reset_n,

    input logic [NUM_WIRED-1:0] wired,

    input logic     cfg_valid,
    input logic     steer_cfg_valid,
    input cfg_req_t cfg_req,

    input logic [NUM_CORES-1:0] core_awake,
    input logic [NUM_CORES-1:0] core_waking,
    input logic [   FILE_W-1:0] lookup_file,

    input logic req_ready,

    input logic              complete_valid,
    input logic [FILE_W-1:0] complete_file,
    input logic [  ID_W-1:0] complete_id,

    input logic [SOURCE_W-1:0] watch_source,
    input logic                pick_message
);

  // reset in the first cycle and in any later one
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && reset_n;

  // configuration requests
  // The configuration unit waits for the answer of each request, so the route
  // table never sees requests in two cycles in a row.
  logic cfg_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) cfg_valid_r <= 1'b0;
    else cfg_valid_r <= cfg_valid;
  end

  always_comb begin
    if (rst_n) assume (!(cfg_valid && cfg_valid_r));
  end

  // the watched source is constant
  logic [SOURCE_W-1:0] watch_first_r;

  always_ff @(posedge i_clk) watch_first_r <= watch_source;

  always_comb begin
    if (started_r) assume (watch_source == watch_first_r);
    assume (32'(watch_source) < NUM_WIRED);
  end

  // gateway and steering
  logic                        steer_valid;
  wired_msg_t                  steer_msg;
  logic                        steer_ready;
  logic                        steered_valid;
  wired_msg_t                  steered_msg;
  logic                        steered_ready;
  logic                        req_valid;
  bank_req_t                   req;
  logic                        gateway_idle;
  logic                        steering_idle;
  logic       [    SLOT_W-1:0] lookup_slot;
  logic                        cfg_done;
  logic       [APB_DATA_W-1:0] cfg_rdata;
  logic                        cfg_error;

  bc_gateway #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WIRED     (NUM_WIRED),
      .NUM_CORE_SETS (NUM_CORE_SETS)
  ) u_gateway (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_wired         (wired),
      .i_cfg_valid     (cfg_valid),
      .i_cfg_req       (cfg_req),
      .o_cfg_done      (cfg_done),
      .o_cfg_rdata     (cfg_rdata),
      .o_cfg_error     (cfg_error),
      .o_steer_valid   (steer_valid),
      .o_steer_msg     (steer_msg),
      .i_steer_ready   (steer_ready),
      .i_steered_valid (steered_valid),
      .i_steered_msg   (steered_msg),
      .o_steered_ready (steered_ready),
      .o_lookup_slot   (lookup_slot),
      .i_lookup_file   (lookup_file),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_complete_valid(complete_valid),
      .i_complete_file (complete_file),
      .i_complete_id   (complete_id),
      .o_drop          (),
      .o_idle          (gateway_idle),
      .o_active        ()
  );

  bc_steering #(
      .NUM_CORES    (NUM_CORES),
      .NUM_CORE_SETS(NUM_CORE_SETS)
  ) u_steering (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg_valid  (steer_cfg_valid),
      .i_cfg_req    (cfg_req),
      .o_cfg_done   (),
      .o_cfg_rdata  (),
      .o_cfg_error  (),
      .i_valid      (steer_valid),
      .i_msg        (steer_msg),
      .o_ready      (steer_ready),
      .o_valid      (steered_valid),
      .o_msg        (steered_msg),
      .i_ready      (steered_ready),
      .i_core_awake (core_awake),
      .i_core_waking(core_waking),
      .o_idle       (steering_idle)
  );

  bc_gateway_checker #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WIRED     (NUM_WIRED),
      .NUM_CORE_SETS (NUM_CORE_SETS)
  ) u_checker (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_wired         (wired),
      .i_cfg_valid     (cfg_valid),
      .i_cfg_req       (cfg_req),
      .cfg_done        (cfg_done),
      .cfg_rdata       (cfg_rdata),
      .cfg_error       (cfg_error),
      .route           (u_gateway.route),
      .write_source    (u_gateway.write_source),
      .edge_mode       (u_gateway.edge_mode),
      .level_mode      (u_gateway.level_mode),
      .held            (u_gateway.held),
      .take            (u_gateway.take),
      .edge_request    (u_gateway.edge_request_r),
      .edge_request_nxt(u_gateway.edge_request_nxt),
      .request         (u_gateway.request),
      .grant_valid     (u_gateway.grant_valid),
      .grant_index     (u_gateway.grant_index),
      .grant           (u_gateway.grant),
      .msg_push        (u_gateway.msg_push),
      .msg_new         (u_gateway.msg_new),
      .route_source    (u_gateway.route_source_r),
      .steered_valid   (steered_valid),
      .steered_take    (u_gateway.steered_take),
      .steered_drop    (u_gateway.steered_drop),
      .steered_msg     (steered_msg),
      .sent_file       (u_gateway.sent_file),
      .req_push        (u_gateway.req_push),
      .req_new         (u_gateway.req_new),
      .complete_valid  (complete_valid),
      .complete_file   (complete_file),
      .complete_id     (complete_id),
      .i_free_source   (watch_source)
  );

  bc_wired_path #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WIRED     (NUM_WIRED)
  ) u_path (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_wired      (wired),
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
      .lookup_slot  (lookup_slot),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .i_free_source(watch_source),
      .i_free_pick  (pick_message)
  );

  // lemmas
  // The message queue agrees with its credits and its head copy, the
  // checker's view of the trigger is the gateway's synchronizer, and a live
  // level message belongs to an enabled level source and sits in exactly one
  // stage or is outstanding. The edge proof takes the count of held and
  // waiting edges.
  localparam int MSG_DEPTH = 4;

  wired_msg_t       queued      [MSG_DEPTH];
  logic       [3:0] on_way;
  logic             queue_lemma;
  logic             level_lemma;

  for (genvar i = 0; i < MSG_DEPTH; i++) begin : g_queued
    assign queued[i] = u_gateway.u_msg_fifo.entry_r[i];
  end

  // Each stage that holds a level message of the watched source counts it,
  // and while the checker has it alive its identity is the table's.
  logic       [MSG_DEPTH+3:0] holds;
  logic       [MSG_DEPTH+3:0] stale;
  wired_msg_t                 stage_msg   [MSG_DEPTH+4];
  logic       [MSG_DEPTH+3:0] stage_valid;

  assign stage_valid[0] = u_gateway.route_valid_r;
  assign stage_msg[0]   = u_gateway.msg_new;
  assign stage_valid[1] = u_steering.in_valid_r;
  assign stage_msg[1]   = u_steering.in_msg_r;
  assign stage_valid[2] = u_steering.cand_valid_r;
  assign stage_msg[2]   = u_steering.cand_msg_r;
  assign stage_valid[3] = u_steering.out_valid_r;
  assign stage_msg[3]   = u_steering.out_msg_r;

  for (genvar i = 0; i < MSG_DEPTH; i++) begin : g_queue_stage
    assign stage_valid[4+i] = 2'(i - int'(u_gateway.u_msg_fifo.read_ptr_r))
        < u_gateway.u_msg_fifo.count_r;
    assign stage_msg[4+i] = queued[i];
  end

  for (genvar i = 0; i < MSG_DEPTH + 4; i++) begin : g_holds
    assign holds[i] = stage_valid[i] && stage_msg[i].level
        && stage_msg[i].source[SOURCE_W-1:0] == watch_source;
    assign stale[i] = holds[i] && u_checker.live_r
        && stage_msg[i].id != u_gateway.route[watch_source].id;
  end

  always_comb begin
    on_way = '0;
    for (int i = 0; i < MSG_DEPTH + 4; i++) on_way = on_way + 4'(holds[i]);
  end

  assign queue_lemma = u_gateway.msg_count_r <= 3'(MSG_DEPTH)
      && u_gateway.u_msg_fifo.count_r <= 3'(MSG_DEPTH)
      && u_gateway.u_msg_fifo.write_ptr_r
      == 2'(u_gateway.u_msg_fifo.read_ptr_r + u_gateway.u_msg_fifo.count_r)
      && u_gateway.msg_count_r == 3'(u_gateway.route_valid_r) + u_gateway.u_msg_fifo.count_r
      && (u_gateway.u_msg_fifo.count_r == '0 || u_gateway.u_msg_fifo.head_r
      == u_gateway.u_msg_fifo.entry_r[u_gateway.u_msg_fifo.read_ptr_r]);

  assign level_lemma = queue_lemma && u_checker.level_view_r
      == {u_gateway.wired_sync[watch_source], u_gateway.u_wired_sync.stage_r[0][watch_source]}
      && (u_checker.mode_moved || (on_way == 4'(u_gateway.in_flight_r[watch_source])
      && !(u_gateway.edge_request_r[watch_source] && u_gateway.level_mode[watch_source])
      && (!u_checker.live_r || u_gateway.level_mode[watch_source])
      && stale == '0 && !(u_checker.live_r && u_gateway.complete_hit_r[watch_source])
      && !(u_gateway.in_flight_r[watch_source] && u_gateway.outstanding_r[watch_source])
      && (!u_checker.sent_r || (u_checker.live_r && u_gateway.outstanding_r[watch_source]))
      && (!u_checker.live_r || ((u_gateway.in_flight_r[watch_source]
      || u_gateway.outstanding_r[watch_source]) && !u_gateway.ended_r[watch_source]))
      && (!(u_checker.live_r && u_gateway.outstanding_r[watch_source])
      || (u_checker.sent_r == u_gateway.matchable_r[watch_source]
      && (!u_checker.sent_r || (u_checker.sent_file_r
      == u_gateway.outstanding_file_r[watch_source]
      && u_checker.sent_id_r == u_gateway.route[watch_source].id))))));

  // Messages between the route stage and the bank request stage are, oldest
  // first, those of the output, candidate and entry stages of steering and then those
  // of the queue. The path checker's count covers them all, and the followed
  // message sits at its place with the fields it took at the route stage.
  logic [3:0] place       [MSG_DEPTH+4];
  logic       path_lemma;

  logic [1:0] queue_offset[  MSG_DEPTH];
  logic [3:0] queue_first;

  always_comb begin
    place[0] = '0;
    place[3] = '0;
    place[2] = {3'b000, u_steering.out_valid_r};
    place[1] = place[2] + {3'b000, u_steering.cand_valid_r};
    queue_first = place[1] + {3'b000, u_steering.in_valid_r};
    for (int i = 0; i < MSG_DEPTH; i++) begin
      queue_offset[i] = 2'(i) - u_gateway.u_msg_fifo.read_ptr_r;
      place[4+i] = queue_first + {2'b00, queue_offset[i]};
    end
  end

  always_comb begin
    path_lemma = queue_lemma && u_path.path_r == 4'(u_steering.out_valid_r)
        + 4'(u_steering.cand_valid_r) + 4'(u_steering.in_valid_r)
        + 4'(u_gateway.u_msg_fifo.count_r)
        && (!u_path.follow_r || u_path.ahead_r < u_path.path_r);
    for (int i = 1; i < MSG_DEPTH + 4; i++) begin
      if (u_path.follow_r && stage_valid[i] && place[i] == u_path.ahead_r
          && (stage_msg[i].source != u_path.picked_r.source
              || stage_msg[i].level != u_path.picked_r.level
              || stage_msg[i].steer != u_path.picked_r.steer
              || stage_msg[i].id != u_path.picked_r.id
              || stage_msg[i].file != u_path.picked_r.file
              || stage_msg[i].core_set != u_path.picked_r.core_set
              || stage_msg[i].slot_in_core != u_path.picked_r.slot_in_core))
        path_lemma = 1'b0;
    end
  end

  // the watched entry keeps to the rules of the route table
  route_t entry;
  logic   route_lemma;

  assign entry = u_gateway.route[watch_source];
  assign route_lemma = (!entry.enable || (entry.id != '0 && 32'(entry.id) < NUM_IDS))
      && (entry.steer ? 32'(entry.core_set) < NUM_CORE_SETS && 32'(entry.slot) < FILES_PER_CORE
                      : 32'(entry.file) < NUM_CORES * FILES_PER_CORE);

  always_comb begin
`ifdef PROOF_PATH
    if (rst_n) path_lemma_check : assert (path_lemma);
`endif
`ifdef PROOF_LATENCY
    if (rst_n) queue_lemma_check : assert (queue_lemma && route_lemma);
`endif
`ifdef PROOF_LEVEL_ONCE
    if (rst_n) level_lemma_check : assert (level_lemma);
`endif
`ifdef PROOF_EDGE_CAUGHT
    if (rst_n) edge_lemma_check : assert (u_checker.edge_kept);
`endif
  end

  logic unused;
  assign unused = ^{req_valid, req, level_lemma, path_lemma, route_lemma};

endmodule
