module bc_formal_deliver
  import bc_pkg::*;
#(
    parameter int BANK = 1,
    parameter int NUM_CORES = 2,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int BANK_BITS = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic reset_n,

    input logic [FILES_PER_BANK-1:0]           best_known,
    input logic [FILES_PER_BANK-1:0][ID_W-1:0] best_id,

    input logic            freg_valid,
    input file_reg_write_t freg,

    input logic               slot_write_valid,
    input logic [LOCAL_W-1:0] slot_write_file,
    input logic [ SLOT_W-1:0] slot_write_slot,

    input logic        upd_valid,
    input row_update_t upd,
    input logic        mod_tick,
    input logic        cfg_valid,
    input cfg_req_t    cfg_req,

    input logic [FILES_PER_BANK-1:0] freeze
);

  // reset in the first cycle and in any later one
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r && reset_n;

  // delivery slice
  logic                   slice_best_known[FILES_PER_BANK];
  logic        [ID_W-1:0] slice_best_id   [FILES_PER_BANK];
  logic                   line_valid;
  line_event_t            line;

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_best
    assign slice_best_known[f] = best_known[f];
    assign slice_best_id[f]    = best_id[f];
  end

  bc_deliver #(
      .BANK          (BANK),
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_deliver (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_best_known      (slice_best_known),
      .i_best_id         (slice_best_id),
      .i_freg_valid      (freg_valid),
      .i_freg            (freg),
      .o_threshold       (),
      .o_deliver_en      (),
      .o_line_valid      (line_valid),
      .o_line            (line),
      .i_slot_write_valid(slot_write_valid),
      .i_slot_write_file (slot_write_file),
      .i_slot_write_slot (slot_write_slot),
      .i_upd_valid       (upd_valid),
      .i_upd             (upd),
      .i_mod_tick        (mod_tick),
      .i_cfg_valid       (cfg_valid),
      .i_cfg_req         (cfg_req),
      .o_cfg_done        (),
      .o_cfg_rdata       (),
      .o_cfg_error       (),
      .i_freeze          (freeze),
      .o_freeze_quiet    (),
      .o_unsent          (),
      .o_timer_open      ()
  );

  // The level and the sent file are read inside the slice, because the level
  // comes out of moderation and a frozen file that is taken shows at no port.
  logic [FILES_PER_BANK-1:0] level;
  logic [FILES_PER_BANK-1:0] sent;
  logic [FILES_PER_BANK-1:0] mark;

  assign level = u_deliver.level_r;
  assign sent  = u_deliver.sent;
  assign mark  = u_deliver.mark_r;

  // waiting changes
  // A change waits from the cycle the level changes, or from the cycle after
  // a slot write, until its file is sent.
  logic [FILES_PER_BANK-1:0] level_last_r;
  logic [FILES_PER_BANK-1:0] moved_r;
  logic [FILES_PER_BANK-1:0] held_r;
  logic [FILES_PER_BANK-1:0] held_frozen_r;
  logic [FILES_PER_BANK-1:0] waiting;
  logic [FILES_PER_BANK-1:0] slot_hit;

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_slot_hit
    assign slot_hit[f] = slot_write_valid && slot_write_file == LOCAL_W'(f);
  end

  assign waiting = held_r | moved_r | (level ^ level_last_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      level_last_r  <= '0;
      moved_r       <= '0;
      held_r        <= '0;
      held_frozen_r <= '0;
    end else begin
      level_last_r  <= level;
      moved_r       <= slot_hit;
      held_r        <= waiting & ~sent;
      held_frozen_r <= waiting & freeze;
    end
  end

  // slots
  logic [SLOT_W-1:0] slot_r[FILES_PER_BANK];

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (!rst_n) slot_r[f] <= file_of(BANK_W'(BANK), LOCAL_W'(f), BANK_BITS);
      else if (slot_hit[f]) slot_r[f] <= slot_write_slot;
    end
  end

  // expected line events
  // An event leaves the slice two cycles after its file is sent, with the
  // level of the sending cycle.
  logic              sent_valid;
  logic [SLOT_W-1:0] sent_slot;
  logic              sent_level;
  logic [       1:0] expect_valid_r;
  logic [SLOT_W-1:0] expect_slot_r  [2];
  logic              expect_level_r [2];

  always_comb begin
    sent_slot = '0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      if (sent[f]) sent_slot = sent_slot | slot_r[f];
    end
  end

  assign sent_valid = sent != '0;
  assign sent_level = (sent & level) != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      expect_valid_r <= '0;
    end else begin
      expect_valid_r <= {expect_valid_r[0], sent_valid};
    end
    expect_slot_r[0]  <= sent_slot;
    expect_slot_r[1]  <= expect_slot_r[0];
    expect_level_r[0] <= sent_level;
    expect_level_r[1] <= expect_level_r[0];
  end

  // cycles passed over
  // Every cycle in which a change waits, unfrozen and unsent, another file is
  // taken or none is, so the count is at least the number of files taken ahead.
  // A freeze starts the count again.
  localparam int WAIT_W = $clog2(FILES_PER_BANK + 1);

  logic [FILES_PER_BANK-1:0] passed;
  logic [WAIT_W-1:0] passed_r[FILES_PER_BANK];

  assign passed = waiting & ~freeze & ~sent;

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_passed
    always_ff @(posedge i_clk) begin
      if (!rst_n || !passed[f]) passed_r[f] <= '0;
      else if (32'(passed_r[f]) < FILES_PER_BANK) passed_r[f] <= passed_r[f] + 1'b1;
    end
  end

  // round-robin order
  // The search starts after the file taken last, frozen or not, and file 0
  // is first after reset. A cycle without a waiting change moves nothing.
  localparam int INDEX_W = $clog2(FILES_PER_BANK);

  logic [INDEX_W-1:0] last_r;
  logic [INDEX_W-1:0] next_index;
  logic [FILES_PER_BANK-1:0] taken;

  always_comb begin
    next_index = last_r;
    taken = '0;
    for (int step = FILES_PER_BANK; step >= 1; step--) begin
      if (waiting[(32'(last_r)+step)%FILES_PER_BANK]) begin
        next_index = INDEX_W'((32'(last_r) + step) % FILES_PER_BANK);
      end
    end
    if (waiting != '0) taken[next_index] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) last_r <= INDEX_W'(FILES_PER_BANK - 1);
    else last_r <= next_index;
  end

  // properties
  logic [FILES_PER_BANK-1:0] within_bound;
  logic                      one_event;
  logic                      frozen_quiet;
  logic                      choice_order;

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_bound
    assign within_bound[f] = !passed[f] || 32'(passed_r[f]) < FILES_PER_BANK - 1;
  end

  assign one_event = (sent & (sent - 1'b1)) == '0 && (sent & ~waiting) == '0
      && line_valid == expect_valid_r[1]
      && (!line_valid || (line.slot == expect_slot_r[1] && line.level == expect_level_r[1]));

  assign frozen_quiet = (sent & freeze) == '0 && (held_frozen_r & ~mark) == '0;

  assign choice_order = sent == (taken & ~freeze);

  always_comb begin
    if (rst_n) begin
`ifdef PROOF_CHOICE_BOUND
      choice_bound_check : assert (within_bound == '1);
`endif
`ifdef PROOF_ONE_EVENT
      one_event_check : assert (one_event);
`endif
`ifdef PROOF_FROZEN_QUIET
      frozen_quiet_check : assert (frozen_quiet);
`endif
`ifdef PROOF_CHOICE_ORDER
      choice_order_check : assert (choice_order);
`endif
    end
  end

endmodule
