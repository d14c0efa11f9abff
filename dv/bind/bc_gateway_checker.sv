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

    input logic     [ NUM_WIRED-1:0] i_wired,
    input logic                      i_cfg_valid,
    input cfg_req_t                  i_cfg_req,
    input logic                      cfg_done,
    input logic     [APB_DATA_W-1:0] cfg_rdata,
    input logic                      cfg_error,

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

  // ROUTE register fields
  localparam int FIELD_ENABLE = 0;
  localparam int FIELD_LEVEL = 1;
  localparam int FIELD_INVERT = 2;
  localparam int FIELD_STEER = 3;
  localparam int FIELD_IDENTITY = 4;
  localparam int FIELD_TARGET = 16;
  localparam int FIELD_SLOT = 20;
  localparam int IDENTITY_BITS = 10;
  localparam int FILE_BITS = 9;
  localparam int CORE_SET_BITS = 4;
  localparam int SLOT_BITS = 2;
  localparam logic [31:0] FIXED_BITS = 32'h01ff_3fff;
  localparam logic [31:0] STEERED_BITS = 32'h003f_3fff;

  // watched source
  // A proof watches a free constant source, and a test the source of the
  // first grant after reset.
  logic                watch_known_r;
  logic [SOURCE_W-1:0] watch_r;
  logic                watch_known;
  logic [SOURCE_W-1:0] watch;
  logic                watch_start;

`ifdef FORMAL
  assign watch_known = 1'b1;
  assign watch       = i_free_source;
  assign watch_start = 1'b0;
`else
  assign watch_known = watch_known_r;
  assign watch       = watch_known_r ? watch_r : grant_index[SOURCE_W-1:0];
  assign watch_start = !watch_known_r && grant_valid;
`endif

  route_t        entry;
  logic   [31:0] entry_word;
  logic          watch_write;
  logic          trigger;

  assign entry       = route[watch];
  assign watch_write = watch_known && write_source[watch];
  assign trigger     = i_wired[watch] ^ entry.invert;

  always_comb begin
    entry_word = '0;
    entry_word[FIELD_ENABLE] = entry.enable;
    entry_word[FIELD_LEVEL] = entry.level;
    entry_word[FIELD_INVERT] = entry.invert;
    entry_word[FIELD_STEER] = entry.steer;
    entry_word[FIELD_IDENTITY+:IDENTITY_BITS] = IDENTITY_BITS'(entry.id);
    if (entry.steer) begin
      entry_word[FIELD_TARGET+:CORE_SET_BITS] = CORE_SET_BITS'(entry.core_set);
      entry_word[FIELD_SLOT+:SLOT_BITS] = SLOT_BITS'(entry.slot);
    end else begin
      entry_word[FIELD_TARGET+:FILE_BITS] = FILE_BITS'(entry.file);
    end
  end

  // open configuration request
  logic                         open_r;
  cfg_req_t                     open_req_r;
  logic                         open_watch;
  logic     [             31:0] data;
  logic     [IDENTITY_BITS-1:0] identity;
  logic     [    FILE_BITS-1:0] target_file;
  logic     [CORE_SET_BITS-1:0] core_set;
  logic     [    SLOT_BITS-1:0] slot;
  logic     [             31:0] write_word;
  logic                         refused;
  logic                         accepted;

  assign data = 32'(open_req_r.wdata);
  assign identity = data[FIELD_IDENTITY+:IDENTITY_BITS];
  assign target_file = data[FIELD_TARGET+:FILE_BITS];
  assign core_set = data[FIELD_TARGET+:CORE_SET_BITS];
  assign slot = data[FIELD_SLOT+:SLOT_BITS];
  assign write_word = data & (data[FIELD_STEER] ? STEERED_BITS : FIXED_BITS);
  assign refused = (data[FIELD_ENABLE] && (identity == '0 || 32'(identity) >= NUM_IDS))
      || (data[FIELD_STEER] ? (32'(core_set) >= NUM_CORE_SETS || 32'(slot) >= FILES_PER_CORE)
                            : 32'(target_file) >= NUM_FILES);
  assign open_watch = open_req_r.addr[2+:SOURCE_W] == watch;
  assign accepted = cfg_done && open_r && open_req_r.write && !refused;

  // A write that switches an enabled source between edge and level breaks a
  // rule of the route table. A waiting edge may then be granted as a level
  // message and be taken for the outstanding one, so the level check stops
  // for good.
  logic mode_moved_r;
  logic mode_moved;

  assign mode_moved = mode_moved_r || (watch_known && accepted && open_watch && entry.enable
      && write_word[FIELD_ENABLE] && write_word[FIELD_LEVEL] != entry.level);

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

  // rises of the trigger and waits of other sources
  logic             trigger_last_r;
  logic             rise;
  logic             rise_idle_r;
  logic [GAP_W-1:0] rise_gap_r;
  logic [GAP_W-1:0] others_gap_r;
  logic             others_waiting;

  assign rise = trigger && !trigger_last_r;
  assign others_waiting = (request & ~(NUM_WIRED'(1) << watch)) != '0;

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

  // cycles since the last route write
  logic [$clog2(SETTLE+1)-1:0] settle_r;
  logic                        settled;

  assign settled = watch_known && settle_r == '0;

  // route entries from the accepted writes
  // A test keeps every entry, so that a read of any source is checked and the
  // watched entry starts from the writes rather than from the table. A proof
  // keeps the entry of its watched source alone, from reset.
  logic [NUM_WIRED-1:0] kept_r;
  logic [         31:0] kept_word_r     [NUM_WIRED];
  logic [ SOURCE_W-1:0] open_source;
  logic [         31:0] shadow_r;
  logic                 open_known;
  logic [         31:0] open_word;
  logic [         31:0] start_word;

  logic                 message_checked;
  logic [         31:0] message_word;

`ifdef FORMAL
  assign open_known      = open_watch;
  assign open_word       = shadow_r;
  assign start_word      = '0;
  assign message_checked = msg_push && route_source[SOURCE_W-1:0] == watch;
  assign message_word    = shadow_r;
`else
  assign open_known = 1'b1;
  assign open_word = kept_r[open_source] ? kept_word_r[open_source] : '0;
  assign start_word = kept_r[watch] ? kept_word_r[watch] : '0;
  assign message_checked = msg_push;
  assign message_word = kept_r[route_source[SOURCE_W-1:0]]
      ? kept_word_r[route_source[SOURCE_W-1:0]] : '0;
`endif

  assign open_source = open_req_r.addr[2+:SOURCE_W];

  // checker state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_known_r  <= 1'b0;
      watch_r        <= '0;
      kept_r         <= '0;
      open_r         <= 1'b0;
      shadow_r       <= '0;
      mode_moved_r   <= 1'b0;
      settle_r       <= '0;
      held_last_r    <= 1'b0;
      owed_r         <= '0;
      trigger_last_r <= 1'b1;
      rise_idle_r    <= 1'b0;
      rise_gap_r     <= '0;
      others_gap_r   <= '0;
      level_view_r   <= '0;
      live_r         <= 1'b0;
      sent_r         <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_known_r <= 1'b1;
        watch_r       <= grant_index[SOURCE_W-1:0];
      end

      if (i_cfg_valid) open_r <= 1'b1;
      else if (cfg_done) open_r <= 1'b0;

      if (accepted) kept_r[open_source] <= 1'b1;
      if (accepted && open_watch) shadow_r <= write_word;
      else if (watch_start) shadow_r <= start_word;

      mode_moved_r <= mode_moved;

      if (watch_write || !watch_known) settle_r <= SETTLE;
      else if (settle_r != '0) settle_r <= settle_r - 1'b1;

      held_last_r <= held[watch];
      if (!settled || watch_write) begin
        owed_r <= 2'(held[watch] && !take[watch]) + 2'(edge_request_nxt[watch]);
      end else begin
        owed_r <= owed_r + 2'(catch) - 2'(edge_grant);
      end

      trigger_last_r <= trigger;
      if (rise) rise_idle_r <= settled && owed_r == '0;
      if (rise) rise_gap_r <= GAP_W'(1);
      else if (32'(rise_gap_r) < EDGE_GAP) rise_gap_r <= rise_gap_r + 1'b1;
      if (others_waiting) others_gap_r <= '0;
      else if (32'(others_gap_r) < EDGE_GAP) others_gap_r <= others_gap_r + 1'b1;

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
    if (!i_rst_n) begin
      open_req_r  <= '0;
      kept_word_r <= '{default: '0};
      sent_file_r <= '0;
      sent_id_r   <= '0;
    end else begin
      if (i_cfg_valid) open_req_r <= i_cfg_req;
      if (accepted) kept_word_r[open_source] <= write_word;
      if (level_sent) begin
        sent_file_r <= sent_file;
        sent_id_r   <= steered_msg.id;
      end
    end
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
  logic route_answer;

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
  // A test checks the message of every source, and a proof that of the
  // watched one.
  logic message_ok;

  assign message_ok = message_word[FIELD_ENABLE] && msg_new.steer == message_word[FIELD_STEER]
      && msg_new.id == ID_W'(message_word[FIELD_IDENTITY+:IDENTITY_BITS])
      && (message_word[FIELD_STEER]
          ? msg_new.core_set == CORE_SET_W'(message_word[FIELD_TARGET+:CORE_SET_BITS])
            && msg_new.slot_in_core == SLOT_IN_CORE_W'(message_word[FIELD_SLOT+:SLOT_BITS])
          : msg_new.file == FILE_W'(message_word[FIELD_TARGET+:FILE_BITS]));
  assign route_whole = (!message_checked || message_ok)
      && (!watch_known || (entry_word == shadow_r && (!req_push || request_ok)));

  // a write is refused when it breaks a rule of the route table and only
  // then, and a read returns the entry of the accepted writes
  assign route_answer = !cfg_done || (open_r
      && cfg_error == (open_req_r.write && refused)
      && (open_req_r.write || !open_known || 32'(cfg_rdata) == open_word));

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
      route_answer_check : assert (route_answer);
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

  // wired source rules
  lookup_contract :
  assert property (lookup_ok)
  else $error("slot lookup returned file %0d", sent_file);

  edge_kept_check :
  assert property (edge_kept)
  else $error("wired source %0d owes %0d edges and holds %0d", watch, owed_r + 2'(catch), holding);

  edge_caught_check :
  assert property (edge_caught)
  else $error("rising edge of wired source %0d not caught", watch);

  level_once_check :
  assert property (level_once)
  else $error("level source %0d granted with a message outstanding or its trigger low", watch);

  route_whole_check :
  assert property (route_whole)
  else
    $error(
        "wired source %0d or message of source %0d differs from the accepted writes",
        watch,
        route_source
    );

  route_answer_check :
  assert property (route_answer)
  else $error("route window answer: error %0b, read data %h", cfg_error, cfg_rdata);
`endif

`ifndef FORMAL
  logic unused;
  assign unused = ^i_free_source;
`endif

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
    .cfg_done        (o_cfg_done),
    .cfg_rdata       (o_cfg_rdata),
    .cfg_error       (o_cfg_error),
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
