module bc_deliver #(
    parameter int BANK = 0,
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int BANK_BITS = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_best_known[FILES_PER_BANK],
    input logic [bc_pkg::ID_W-1:0] i_best_id   [FILES_PER_BANK],

    input logic                    i_freg_valid,
    input bc_pkg::file_reg_write_t i_freg,

    output logic [bc_pkg::ID_W-1:0] o_threshold [FILES_PER_BANK],
    output logic                    o_deliver_en[FILES_PER_BANK],

    output logic                o_line_valid,
    output bc_pkg::line_event_t o_line,

    input logic                       i_slot_write_valid,
    input logic [bc_pkg::LOCAL_W-1:0] i_slot_write_file,
    input logic [ bc_pkg::SLOT_W-1:0] i_slot_write_slot,

    input logic                i_upd_valid,
    input bc_pkg::row_update_t i_upd,
    input logic                i_mod_tick,

    input  logic                                      i_cfg_valid,
    input  bc_pkg::cfg_req_t                          i_cfg_req,
    output logic                                      o_cfg_done,
    output logic             [bc_pkg::APB_DATA_W-1:0] o_cfg_rdata,
    output logic                                      o_cfg_error,

    input  logic [FILES_PER_BANK-1:0] i_freeze,
    output logic                      o_freeze_quiet,
    output logic                      o_unsent,
    output logic                      o_timer_open
);

  import bc_pkg::*;

  logic [SLOT_W-1:0] slot_r[FILES_PER_BANK];
  logic [ID_W-1:0] threshold_r[FILES_PER_BANK];
  logic deliver_en_r[FILES_PER_BANK];
  logic line_valid_r;
  line_event_t line_r;

  logic [FILES_PER_BANK-1:0] level_r;
  logic [FILES_PER_BANK-1:0] mark_r;
  logic [FILES_PER_BANK-1:0] mark_nxt;
  logic [FILES_PER_BANK-1:0] deliverable;
  logic [FILES_PER_BANK-1:0] sent;
  logic [FILES_PER_BANK-1:0] freg_hit;
  logic [FILES_PER_BANK-1:0] slot_hit;
  logic [FILES_PER_BANK-1:0] urgent;
  logic [FILES_PER_BANK-1:0] released;
  logic [ID_W-1:0] urgency[FILES_PER_BANK];
  logic counting;

  bc_moderation #(
      .BANK          (BANK),
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_BANKS     (NUM_BANKS)
  ) u_moderation (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_best_known (i_best_known),
      .i_deliverable(deliverable),
      .i_upd_valid  (i_upd_valid),
      .i_upd        (i_upd),
      .i_mod_tick   (i_mod_tick),
      .i_cfg_valid  (i_cfg_valid),
      .i_cfg_req    (i_cfg_req),
      .o_cfg_done   (o_cfg_done),
      .o_cfg_rdata  (o_cfg_rdata),
      .o_cfg_error  (o_cfg_error),
      .o_urgency    (urgency),
      .o_released   (released),
      .o_timer_open (o_timer_open),
      .o_counting   (counting)
  );

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_file
    logic level_nxt;

    assign freg_hit[f] = i_freg_valid && i_freg.local_file == LOCAL_W'(f);
    assign slot_hit[f] = i_slot_write_valid && i_slot_write_file == LOCAL_W'(f);

    assign deliverable[f] = i_best_known[f] && i_best_id[f] != '0 && deliver_en_r[f]
        && (threshold_r[f] == '0 || i_best_id[f] < threshold_r[f]);
    assign urgent[f] = i_best_id[f] < urgency[f];

    // an unknown best leaves the line where it is
    assign level_nxt = i_best_known[f] ? deliverable[f] && (urgent[f] || released[f]) : level_r[f];

    // A slot write marks the file so its level reaches the new slot.
    assign mark_nxt[f] = (mark_r[f] && !sent[f]) || level_nxt != level_r[f] || slot_hit[f];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        threshold_r[f] <= '0;
        deliver_en_r[f] <= 1'b0;
        slot_r[f] <= file_of(BANK_W'(BANK), LOCAL_W'(f), BANK_BITS);
        level_r[f] <= 1'b0;
      end else begin
        if (freg_hit[f] && i_freg.reg_sel == FREG_THRESHOLD) threshold_r[f] <= i_freg.value;
        if (freg_hit[f] && i_freg.reg_sel == FREG_DELIVER) deliver_en_r[f] <= i_freg.value[0];
        if (slot_hit[f]) slot_r[f] <= i_slot_write_slot;
        level_r[f] <= level_nxt;
      end
    end
  end

  // one line event a cycle
  // the choice among marked files and the slot select take one stage each,
  // because together they do not fit one cycle at full size.
  logic        [FILES_PER_BANK-1:0] sent_r;
  logic        [FILES_PER_BANK-1:0] line_file_r;
  logic                             sent_valid_r;
  logic                             sent_level_r;
  line_event_t                      line_nxt;

  // round-robin choice
  // The choice runs on the marks alone and the freeze only masks its result,
  // because the freeze arrives late in the cycle. A frozen file that is chosen
  // sends nothing and is passed over like a sent one.
  logic        [FILES_PER_BANK-1:0] after_r;
  logic        [FILES_PER_BANK-1:0] marked_after;
  logic        [FILES_PER_BANK-1:0] after_below;
  logic        [FILES_PER_BANK-1:0] marked_below;
  logic        [FILES_PER_BANK-1:0] chosen;
  logic                             wrap;

  assign marked_after = mark_r & after_r;

  // lowest-first searches by log-depth prefix OR
  if (FILES_PER_BANK > 1) begin : g_prefix
    always_comb begin
      after_below  = {marked_after[FILES_PER_BANK-2:0], 1'b0};
      marked_below = {mark_r[FILES_PER_BANK-2:0], 1'b0};
      for (int step = 1; step < FILES_PER_BANK; step = step * 2) begin
        after_below  = after_below | (after_below << step);
        marked_below = marked_below | (marked_below << step);
      end
    end
  end else begin : g_single
    assign after_below  = '0;
    assign marked_below = '0;
  end

  assign wrap   = marked_after == '0;
  assign chosen = wrap ? mark_r & ~marked_below : marked_after & ~after_below;
  assign sent   = chosen & ~i_freeze;

  // the files above the chosen one are those with a marked file below them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) after_r <= '0;
    else if (mark_r != '0) after_r <= wrap ? marked_below : after_below;
  end

  always_comb begin
    line_nxt = '0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      line_nxt.slot = line_nxt.slot | (slot_r[f] & {SLOT_W{sent_r[f]}});
    end
    line_nxt.level = sent_level_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
      sent_r <= '0;
      line_file_r <= '0;
      sent_valid_r <= 1'b0;
      sent_level_r <= 1'b0;
      line_valid_r <= 1'b0;
      line_r <= '0;
    end else begin
      mark_r <= mark_nxt;
      sent_r <= sent;
      line_file_r <= sent_r;
      sent_valid_r <= |sent;
      sent_level_r <= |(level_r & sent);
      line_valid_r <= sent_valid_r;
      line_r <= line_nxt;
    end
  end

  assign o_threshold    = threshold_r;
  assign o_deliver_en   = deliver_en_r;
  assign o_line_valid   = line_valid_r;
  assign o_line         = line_r;

  // A level change counts from the cycle it is seen, before its mark is set,
  // and so does a row update that moderation is still counting, so the block
  // never looks idle between a row update and its line event.
  assign o_unsent       = |mark_r || |mark_nxt || counting || sent_valid_r || line_valid_r;
  assign o_freeze_quiet = ((sent_r | line_file_r) & i_freeze) == '0;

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

  assert property (i_freg_valid |-> freg_hit != '0);
  assert property (i_slot_write_valid |-> slot_hit != '0);

  // line rules
  // The files of a bank are checked together over these vectors. One
  // assertion per file made the full-size harness too large for the fast
  // form of the simulator.
  logic [FILES_PER_BANK-1:0] known;
  logic [FILES_PER_BANK-1:0] unknown;
  logic [FILES_PER_BANK-1:0] id_legal;
  logic [FILES_PER_BANK-1:0] blocked;
  logic [FILES_PER_BANK-1:0] over_threshold;
  logic [FILES_PER_BANK-1:0] held;
  logic [FILES_PER_BANK-1:0] raised;

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      known[f] = i_best_known[f];
      id_legal[f] = 32'(i_best_id[f]) < NUM_IDS;
      blocked[f] = i_best_id[f] == '0 || !deliver_en_r[f];
      over_threshold[f] = threshold_r[f] != '0 && i_best_id[f] >= threshold_r[f];
    end
  end

  assign unknown = ~known;

  assert property ((known & ~id_legal) == '0);
  assert property (unknown != '0 |=> ($past(unknown) & (level_r ^ $past(level_r))) == '0);
  assert property ((known & blocked) != '0 |=> ($past(known & blocked) & level_r) == '0);
  assert property ((known & over_threshold) != '0 |=> ($past(
      known & over_threshold
  ) & level_r) == '0);
  assert property (((level_r ^ $past(level_r)) & ~mark_r) == '0);

  // held and not urgent
  assign held   = known & deliverable & ~urgent & ~released;
  assign raised = known & deliverable & (urgent | released);

  assert property (held != '0 |=> ($past(held) & level_r) == '0);
  assert property (raised != '0 |=> ($past(raised) & ~level_r) == '0);

  // line event pipeline
  assert property ($onehot0(sent_r));
  assert property (sent_valid_r == (sent_r != '0));
  assert property (line_file_r == $past(sent_r));
  assert property (line_valid_r == (line_file_r != '0));

  // frozen files
  assert property ((sent_r & $past(i_freeze)) == '0);
  assert property (($past(mark_r & i_freeze) & ~mark_r) == '0);
  assert property (o_freeze_quiet |-> ((sent_r | line_file_r) & i_freeze) == '0);
  assert property ($past(o_freeze_quiet) && (i_freeze & ~$past(i_freeze)) == '0 |-> o_freeze_quiet);

  // an event takes its slot one cycle after the choice, so a slot write must
  // not meet a chosen event of its file
  assert property ((slot_hit & sent_r) == '0);

  // choice bound
  // A marked file that is not frozen counts the cycles in which it is not
  // sent, and it must be sent by the FILES_PER_BANK-th. A freeze starts the
  // count again.
  localparam int WAIT_W = $clog2(FILES_PER_BANK + 1);

  logic [FILES_PER_BANK-1:0] ready;
  logic [FILES_PER_BANK-1:0] overdue;
  logic [        WAIT_W-1:0] waited_r[FILES_PER_BANK];

  assign ready = mark_r & ~i_freeze;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      if (!i_rst_n || !ready[f] || sent[f]) waited_r[f] <= '0;
      else waited_r[f] <= waited_r[f] + 1'b1;
    end
  end

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      overdue[f] = ready[f] && 32'(waited_r[f]) >= FILES_PER_BANK;
    end
  end

  assert property (overdue == '0);
`endif

endmodule
