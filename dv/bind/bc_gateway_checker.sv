module bc_gateway_checker
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    parameter int NUM_CORE_SETS = 16,
    localparam int SOURCE_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [NUM_WIRED-1:0] i_wired,
    input logic                     i_cfg_valid,
    input cfg_req_t                 i_cfg_req,

    input route_t                 route       [NUM_WIRED],
    input logic   [NUM_WIRED-1:0] write_source,
    input logic   [NUM_WIRED-1:0] edge_mode,
    input logic   [NUM_WIRED-1:0] level_mode,

    input logic [NUM_WIRED-1:0] held,
    input logic [NUM_WIRED-1:0] take,
    input logic [NUM_WIRED-1:0] edge_request,
    input logic [NUM_WIRED-1:0] edge_request_nxt,
    input logic [NUM_WIRED-1:0] request,
    input logic                 grant_valid,
    input logic [  WIRED_W-1:0] grant_index,
    input logic [NUM_WIRED-1:0] grant,

    input logic                     msg_push,
    input wired_msg_t               msg_new,
    input logic       [WIRED_W-1:0] route_source,

    input logic                    steered_valid,
    input logic                    steered_take,
    input logic                    steered_drop,
    input wired_msg_t              steered_msg,
    input logic       [FILE_W-1:0] sent_file,
    input logic                    req_push,
    input bank_req_t               req_new,

    input logic              complete_valid,
    input logic [FILE_W-1:0] complete_file,
    input logic [  ID_W-1:0] complete_id,

    input logic [SOURCE_W-1:0] i_free_source
);

  localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int FOLD_W = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam int SETTLE = 4;
  localparam int EDGE_GAP = 8;
  localparam int GAP_W = $clog2(EDGE_GAP + 1);

  // watched source
  // A proof watches a free constant source. A test watches the source of the
  // first grant after reset, and takes its route entry from the table then.
  logic                watch_known_r;
  logic [SOURCE_W-1:0] watch_r;
  logic                watch_known;
  logic [SOURCE_W-1:0] watch;
  logic                watch_start;

`ifdef FORMAL
  assign watch_known = 1'b1;
  assign watch       = i_free_source;
  assign watch_start = 1'b0;

  always_ff @(posedge i_clk) begin
    watch_known_r <= 1'b1;
    watch_r       <= i_free_source;
  end
`else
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
  assign watch_start = !watch_known_r && grant_valid;
`endif

  route_t entry;
  logic   watch_write;
  logic   trigger;

  assign entry       = route[watch];
  assign watch_write = watch_known && write_source[watch];
  assign trigger     = i_wired[watch] ^ entry.invert;

  // cycles since the last route write
  logic [$clog2(SETTLE+1)-1:0] settle_r;
  logic                        settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settle_r <= '0;
    else if (watch_write || !watch_known) settle_r <= SETTLE;
    else if (settle_r != '0) settle_r <= settle_r - 1'b1;
  end

  assign settled = watch_known && settle_r == '0;

  // edges owed
  // Each rise of the capture cell is one edge, held in the cell until it is
  // taken and then in the request flop until its grant. Around a route write
  // the count is taken from the source again, as the write may drop an edge.
  logic       held_last_r;
  logic       catch;
  logic       edge_grant;
  logic [1:0] owed_r;
  logic [1:0] holding;

  assign catch      = held[watch] && !held_last_r;
  assign edge_grant = grant[watch] && edge_mode[watch];
  assign holding    = 2'(held[watch]) + 2'(edge_request[watch]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_last_r <= 1'b0;
      owed_r      <= '0;
    end else begin
      held_last_r <= held[watch];
      if (!settled || watch_write) begin
        owed_r <= 2'(held[watch] && !take[watch]) + 2'(edge_request_nxt[watch]);
      end else begin
        owed_r <= owed_r + 2'(catch) - 2'(edge_grant);
      end
    end
  end

  // rises of the trigger and waits of other sources
  logic             trigger_last_r;
  logic             rise;
  logic             rise_idle_r;
  logic [GAP_W-1:0] rise_gap_r;
  logic [GAP_W-1:0] others_gap_r;
  logic             others_waiting;

  assign rise = trigger && !trigger_last_r;
  assign others_waiting = (request & ~(NUM_WIRED'(1) << watch)) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_last_r <= 1'b1;
      rise_idle_r    <= 1'b0;
      rise_gap_r     <= '0;
      others_gap_r   <= '0;
    end else begin
      trigger_last_r <= trigger;
      if (rise) rise_idle_r <= settled && owed_r == '0;
      if (rise) rise_gap_r <= GAP_W'(1);
      else if (32'(rise_gap_r) < EDGE_GAP) rise_gap_r <= rise_gap_r + 1'b1;
      if (others_waiting) others_gap_r <= '0;
      else if (32'(others_gap_r) < EDGE_GAP) others_gap_r <= others_gap_r + 1'b1;
    end
  end

  // level messages
  // A level message lives from its grant until a completion names the file
  // it went to and its identity, or a route write ends it. A dropped message
  // stays alive and matches no completion.
  logic [       1:0] level_view_r;
  logic              level_view;
  logic              level_grant;
  logic              level_sent;
  logic              complete_hit;
  logic              live_r;
  logic              sent_r;
  logic [FILE_W-1:0] sent_file_r;
  logic [  ID_W-1:0] sent_id_r;

  assign level_view = level_view_r[1] ^ entry.invert;
  assign level_grant = grant[watch] && level_mode[watch];
  assign level_sent = live_r && steered_take && steered_msg.level && !steered_drop
      && steered_msg.source[SOURCE_W-1:0] == watch;
  assign complete_hit = sent_r && complete_valid && complete_file == sent_file_r
      && complete_id == sent_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_view_r <= '0;
      live_r       <= 1'b0;
      sent_r       <= 1'b0;
    end else begin
      level_view_r <= {level_view_r[0], i_wired[watch]};
      if (watch_write || complete_hit || watch_start) begin
        live_r <= 1'b0;
        sent_r <= 1'b0;
      end else if (level_grant) begin
        live_r <= 1'b1;
      end else if (level_sent) begin
        sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (level_sent) begin
      sent_file_r <= sent_file;
      sent_id_r   <= steered_msg.id;
    end
  end

  // route entry from the accepted writes
  logic     cfg_valid_r;
  cfg_req_t cfg_req_r;
  route_t   written;
  logic     refused;
  route_t   shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_valid_r <= 1'b0;
    else cfg_valid_r <= i_cfg_valid;
    if (i_cfg_valid) cfg_req_r <= i_cfg_req;
  end

  always_comb begin
    written        = '0;
    written.enable = cfg_req_r.wdata[ROUTE_ENABLE_BIT];
    written.level  = cfg_req_r.wdata[ROUTE_LEVEL_BIT];
    written.invert = cfg_req_r.wdata[ROUTE_INVERT_BIT];
    written.steer  = cfg_req_r.wdata[ROUTE_STEER_BIT];
    written.id     = cfg_req_r.wdata[ROUTE_ID_LSB+:ID_W];
    if (written.steer) begin
      written.core_set = cfg_req_r.wdata[ROUTE_SET_LSB+:CORE_SET_W];
      written.slot     = cfg_req_r.wdata[ROUTE_SLOT_LSB+:SLOT_IN_CORE_W];
    end else begin
      written.file = cfg_req_r.wdata[ROUTE_FILE_LSB+:FILE_W];
    end
    refused = (written.enable && (written.id == '0 || 32'(written.id) >= NUM_IDS))
        || (written.steer ? 32'(written.core_set) >= NUM_CORE_SETS
                            || 32'(written.slot) >= FILES_PER_CORE
                          : 32'(written.file) >= NUM_FILES);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (watch_start) begin
      shadow_r <= route[grant_index[SOURCE_W-1:0]];
    end else if (cfg_valid_r && cfg_req_r.write && !refused
                 && cfg_req_r.addr[2+:SOURCE_W] == watch) begin
      shadow_r <= written;
    end
  end

  // A write that switches an enabled source between edge and level breaks a
  // rule of the route table. A waiting edge may then be granted as a level
  // message and be taken for the outstanding one, so the level check stops
  // for good.
  logic mode_moved_r;
  logic mode_moved;

  assign mode_moved = mode_moved_r || (watch_write && entry.enable && written.enable
      && written.level != entry.level);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mode_moved_r <= 1'b0;
    else mode_moved_r <= mode_moved;
  end

  // bank request of a steered message
  logic [BANK_W-1:0] expect_bank;
  logic              request_ok;

  always_comb begin
    expect_bank = '0;
    if (BANK_BITS > 0) begin
      for (int b = 0; b < FILE_W; b++) expect_bank[b%FOLD_W] ^= sent_file[b];
    end
  end

  assign request_ok = req_new.bank == expect_bank && req_new.op.kind == OP_SET
      && req_new.op.local_file == LOCAL_W'(sent_file >> BANK_BITS)
      && req_new.op.word == steered_msg.id[BIT_W+:WORD_W]
      && req_new.op.data == DATA_W'(1) << steered_msg.id[BIT_W-1:0]
      && req_new.op.sets == SET_COUNT_W'(1);

  // properties
  logic edge_kept;
  logic edge_caught;
  logic level_once;
  logic route_whole;
  logic watch_message;

  // every caught edge is held or waiting until its grant, and a grant takes one
  assign edge_kept = !(settled && (owed_r + 2'(catch) != holding || (edge_grant && owed_r == '0)));

  // a rise 8 cycles after one that found the source idle, with no other
  // source waiting, is caught
  assign edge_caught = !(settled && edge_mode[watch] && rise && rise_idle_r
      && 32'(rise_gap_r) >= EDGE_GAP
      && 32'(others_gap_r) >= EDGE_GAP && !held[watch]);

  // a level message only for a high trigger, one at a time
  assign level_once = !(watch_known && !mode_moved && level_grant && (live_r || !level_view));

  // the table holds the accepted writes, and a message carries the entry of
  // its source as a whole, with the file and identity of its bank request
  assign watch_message = msg_push && route_source[SOURCE_W-1:0] == watch;
  assign route_whole = !watch_known || (entry == shadow_r && (!watch_message
      || (shadow_r.enable && msg_new.steer == shadow_r.steer && msg_new.id == shadow_r.id
      && (shadow_r.steer ? msg_new.core_set == shadow_r.core_set
                           && msg_new.slot_in_core == shadow_r.slot
                         : msg_new.file == shadow_r.file)))
      && (!req_push || request_ok));

  // looked-up file of a steered message
  logic lookup_ok;

  assign lookup_ok = !(steered_valid && steered_msg.steer && 32'(sent_file) >= NUM_FILES);

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      lookup_contract : assume (lookup_ok);
`ifdef PROOF_EDGE_KEPT
      edge_kept_check : assert (edge_kept);
`endif
`ifdef PROOF_EDGE_CAUGHT
      edge_caught_check : assert (edge_caught);
`endif
`ifdef PROOF_LEVEL_ONCE
      level_once_check : assert (level_once);
`endif
`ifdef PROOF_ROUTE_WHOLE
      route_whole_check : assert (route_whole);
`endif
    end
  end
`else
  lookup_contract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_ok)
  else $error("slot lookup returned file %0d", sent_file);

  edge_kept_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_kept)
  else $error("wired source %0d owes %0d edges and holds %0d", watch, owed_r + 2'(catch), holding);

  edge_caught_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_caught)
  else $error("rising edge of wired source %0d not caught", watch);

  level_once_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_once)
  else $error("level source %0d granted with a message outstanding or its trigger low", watch);

  route_whole_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) route_whole)
  else $error("wired source %0d: route entry or message differs from the accepted writes", watch);
`endif

  logic unused;
  assign unused = ^{watch_r, watch_known_r};

endmodule

`ifndef FORMAL
bind bc_gateway bc_gateway_checker #(
    .NUM_CORES     (NUM_CORES),
    .FILES_PER_CORE(FILES_PER_CORE),
    .NUM_IDS       (NUM_IDS),
    .NUM_BANKS     (NUM_BANKS),
    .NUM_WIRED     (NUM_WIRED),
    .NUM_CORE_SETS (NUM_CORE_SETS)
) u_gateway_checker (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_wired         (i_wired),
    .i_cfg_valid     (i_cfg_valid),
    .i_cfg_req       (i_cfg_req),
    .route           (route),
    .write_source    (write_source),
    .edge_mode       (edge_mode),
    .level_mode      (level_mode),
    .held            (held),
    .take            (take),
    .edge_request    (edge_request_r),
    .edge_request_nxt(edge_request_nxt),
    .request         (request),
    .grant_valid     (grant_valid),
    .grant_index     (grant_index),
    .grant           (grant),
    .msg_push        (msg_push),
    .msg_new         (msg_new),
    .route_source    (route_source_r),
    .steered_valid   (i_steered_valid),
    .steered_take    (steered_take),
    .steered_drop    (steered_drop),
    .steered_msg     (i_steered_msg),
    .sent_file       (sent_file),
    .req_push        (req_push),
    .req_new         (req_new),
    .complete_valid  (i_complete_valid),
    .complete_file   (i_complete_file),
    .complete_id     (i_complete_id),
    .i_free_source   ('0)
);
`endif
