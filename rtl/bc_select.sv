module bc_select #(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / bc_pkg::WORD_BITS,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_upd_valid,
    input bc_pkg::row_update_t i_upd,

    input logic                       i_claim_valid,
    input logic [bc_pkg::LOCAL_W-1:0] i_claim_file,

    output logic                o_rescan_valid,
    output bc_pkg::rescan_req_t o_rescan,
    input  logic                i_rescan_ready,

    output logic                    o_best_known[FILES_PER_BANK],
    output logic [bc_pkg::ID_W-1:0] o_best_id   [FILES_PER_BANK],
    output logic                    o_busy
);

  import bc_pkg::*;

  typedef logic [WORDS_PER_FILE-1:0] summary_t;

  function automatic logic [WORD_W-1:0] lowest_word(input summary_t bits);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int w = WORDS_PER_FILE - 1; w >= 0; w--) begin
      if (bits[w]) word = WORD_W'(w);
    end
    return word;
  endfunction

  function automatic summary_t word_onehot(input logic [WORD_W-1:0] word);
    summary_t onehot;
    for (int w = 0; w < WORDS_PER_FILE; w++) begin
      onehot[w] = word == WORD_W'(w);
    end
    return onehot;
  endfunction

  function automatic summary_t words_below(input logic [WORD_W-1:0] word);
    summary_t below;
    for (int w = 0; w < WORDS_PER_FILE; w++) begin
      below[w] = WORD_W'(w) < word;
    end
    return below;
  endfunction

  // bit f of the result is bit f - span of the input
  function automatic logic [FILES_PER_BANK-1:0] shift_up(input logic [FILES_PER_BANK-1:0] bits,
                                                         input int span);
    logic [FILES_PER_BANK-1:0] shifted;
    shifted = '0;
    for (int f = span; f < FILES_PER_BANK; f++) begin
      shifted[f] = bits[f-span];
    end
    return shifted;
  endfunction

  // per-file state
  summary_t                      summary_r    [FILES_PER_BANK];
  logic                          cvalid_r     [FILES_PER_BANK];
  logic     [        WORD_W-1:0] cw_r         [FILES_PER_BANK];
  logic     [         BIT_W-1:0] cbit_r       [FILES_PER_BANK];
  logic                          cmulti_r     [FILES_PER_BANK];
  logic                          outstanding_r[FILES_PER_BANK];

  logic     [FILES_PER_BANK-1:0] need_r;

  logic     [FILES_PER_BANK-1:0] upd_hit;
  logic     [FILES_PER_BANK-1:0] claim_sel;
  logic     [FILES_PER_BANK-1:0] claim_hit;
  logic     [FILES_PER_BANK-1:0] load_hit;
  logic     [FILES_PER_BANK-1:0] need_nxt;
  logic     [FILES_PER_BANK-1:0] early_needed;
  logic     [        WORD_W-1:0] early_word   [FILES_PER_BANK];

  summary_t                      upd_onehot;
  summary_t                      upd_below;

  assign upd_onehot = word_onehot(i_upd.word);
  assign upd_below  = words_below(i_upd.word);

  // moderation takes the set count, not this slice
  logic [SET_COUNT_W-1:0] unused_sets;
  assign unused_sets = i_upd.sets;

  // rescan request register
  logic        rescan_free;
  logic        rescan_valid_nxt;
  rescan_req_t rescan_nxt;
  logic        early_valid;
  logic        pick_valid;

  // The claim decision comes late in the cycle from the bank's issue stage.
  // Every file computes its claimed state from the head's file number ahead of
  // it, so the decision only selects between two finished next states.
  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_file
    summary_t              summary_upd;
    summary_t              summary_claimed;
    summary_t              cw_onehot;
    summary_t              rest;
    logic                  cvalid_upd;
    logic     [WORD_W-1:0] cw_upd;
    logic     [ BIT_W-1:0] cbit_upd;
    logic                  cmulti_upd;
    logic                  outstanding_upd;
    logic                  known_upd;
    logic                  known_claimed;
    logic     [  ID_W-1:0] best_upd;
    logic                  best_known_nxt;
    logic                  outstanding_nxt;

    assign upd_hit[f]      = i_upd_valid && i_upd.local_file == LOCAL_W'(f);
    assign claim_sel[f]    = i_claim_file == LOCAL_W'(f);
    assign claim_hit[f]    = i_claim_valid && claim_sel[f];

    // early rescan target if this file is claimed now
    assign cw_onehot       = word_onehot(cw_r[f]);
    assign rest            = cmulti_r[f] ? summary_r[f] : summary_r[f] & ~cw_onehot;
    assign early_needed[f] = |rest;
    assign early_word[f]   = lowest_word(rest);

    // row update
    always_comb begin
      summary_upd = summary_r[f];
      cvalid_upd = cvalid_r[f];
      cw_upd = cw_r[f];
      cbit_upd = cbit_r[f];
      cmulti_upd = cmulti_r[f];
      outstanding_upd = outstanding_r[f];
      if (upd_hit[f]) begin
        summary_upd = (summary_r[f] & ~upd_onehot) | (upd_onehot & {WORDS_PER_FILE{i_upd.nonzero}});
        if (i_upd.nonzero && !(|(summary_r[f] & upd_below))) begin
          cvalid_upd = 1'b1;
          cw_upd = i_upd.word;
          cbit_upd = i_upd.best_bit;
          cmulti_upd = i_upd.multi;
        end else if (!i_upd.nonzero && cw_r[f] == i_upd.word) begin
          cvalid_upd = 1'b0;
        end
        if (i_upd.rescan) outstanding_upd = 1'b0;
      end
    end

    assign known_upd = cvalid_upd || summary_upd == '0;
    assign best_upd = cvalid_upd ? {cw_upd, cbit_upd} : '0;

    // the claim took the cached bit
    assign summary_claimed = cmulti_r[f] ? summary_upd : summary_upd & ~cw_onehot;
    assign known_claimed = summary_claimed == '0;

    assign best_known_nxt = claim_hit[f] ? known_claimed : known_upd;
    assign outstanding_nxt = outstanding_upd || load_hit[f];
    assign need_nxt[f] = !best_known_nxt && !outstanding_nxt;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        summary_r[f] <= '0;
        cvalid_r[f] <= 1'b0;
        cw_r[f] <= '0;
        cbit_r[f] <= '0;
        cmulti_r[f] <= 1'b0;
        outstanding_r[f] <= 1'b0;
        o_best_known[f] <= 1'b1;
        o_best_id[f] <= '0;
      end else begin
        summary_r[f] <= claim_hit[f] ? summary_claimed : summary_upd;
        cvalid_r[f] <= cvalid_upd && !claim_hit[f];
        cw_r[f] <= cw_upd;
        cbit_r[f] <= cbit_upd;
        cmulti_r[f] <= cmulti_upd;
        outstanding_r[f] <= outstanding_nxt;
        o_best_known[f] <= best_known_nxt;
        o_best_id[f] <= claim_hit[f] ? '0 : best_upd;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) need_r <= '0;
    else need_r <= need_nxt;
  end

  // first and second files that need a rescan
  logic [FILES_PER_BANK-1:0] any_upto;
  logic [FILES_PER_BANK-1:0] many_upto;
  logic [FILES_PER_BANK-1:0] any_below;
  logic [FILES_PER_BANK-1:0] many_below;
  logic [FILES_PER_BANK-1:0] first;
  logic [FILES_PER_BANK-1:0] second;

  always_comb begin
    any_upto  = need_r;
    many_upto = '0;
    for (int span = 1; span < FILES_PER_BANK; span = span * 2) begin
      many_upto = many_upto | shift_up(many_upto, span) | (any_upto & shift_up(any_upto, span));
      any_upto  = any_upto | shift_up(any_upto, span);
    end
  end

  assign any_below  = shift_up(any_upto, 1);
  assign many_below = shift_up(many_upto, 1);
  assign first      = need_r & ~any_below;
  assign second     = need_r & any_below & ~many_below;

  logic     [LOCAL_W-1:0] first_file;
  logic     [LOCAL_W-1:0] second_file;
  summary_t               first_summary;
  summary_t               second_summary;
  logic     [ WORD_W-1:0] claim_word;
  logic                   claim_outstanding;
  logic                   claim_early;

  // Both selects are one-hot, so they are written as AND-OR trees. An if per
  // file would describe a 64-deep priority chain.
  always_comb begin
    first_file = '0;
    second_file = '0;
    first_summary = '0;
    second_summary = '0;
    claim_word = '0;
    claim_outstanding = 1'b0;
    claim_early = 1'b0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      first_file = first_file | (LOCAL_W'(f) & {LOCAL_W{first[f]}});
      second_file = second_file | (LOCAL_W'(f) & {LOCAL_W{second[f]}});
      first_summary = first_summary | (summary_r[f] & {WORDS_PER_FILE{first[f]}});
      second_summary = second_summary | (summary_r[f] & {WORDS_PER_FILE{second[f]}});
      claim_word = claim_word | (early_word[f] & {WORD_W{claim_sel[f]}});
      claim_outstanding = claim_outstanding | (outstanding_r[f] && claim_sel[f]);
      claim_early = claim_early | (early_needed[f] && claim_sel[f]);
    end
  end

  // A file whose row update lands this cycle is passed over because the update
  // may change its lowest word. At most one file is updated per cycle, which
  // lets the second candidate stand in for the first and keeps the write stage
  // off the 64-file pick.
  logic                      first_skipped;
  logic [FILES_PER_BANK-1:0] pick;
  logic [       LOCAL_W-1:0] pick_file;
  logic [        WORD_W-1:0] pick_word;

  assign first_skipped = i_upd_valid && i_upd.local_file == first_file;
  assign pick          = first_skipped ? second : first;
  assign pick_valid    = first_skipped ? |second : |need_r;
  assign pick_file     = first_skipped ? second_file : first_file;
  assign pick_word     = first_skipped ? lowest_word(second_summary) : lowest_word(first_summary);

  // A claim whose file already has a rescan in flight sends no early one, so the
  // file never has two. The rescan result then leaves it unknown and the picker
  // asks again.
  assign early_valid   = i_claim_valid && claim_early && !claim_outstanding;
  assign rescan_free   = !o_rescan_valid || i_rescan_ready;

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      load_hit[f] = rescan_free && (early_valid ? claim_sel[f] : pick[f]);
    end
  end

  always_comb begin
    rescan_valid_nxt = o_rescan_valid && !i_rescan_ready;
    rescan_nxt = o_rescan;
    if (rescan_free && (early_valid || pick_valid)) begin
      rescan_valid_nxt = 1'b1;
      rescan_nxt.local_file = early_valid ? i_claim_file : pick_file;
      rescan_nxt.word = early_valid ? claim_word : pick_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rescan_valid <= 1'b0;
      o_rescan <= '0;
    end else begin
      o_rescan_valid <= rescan_valid_nxt;
      o_rescan <= rescan_nxt;
    end
  end

  always_comb begin
    o_busy = 1'b0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      o_busy = o_busy | !o_best_known[f];
    end
  end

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

  // interface rules
  assert property (o_rescan_valid && !i_rescan_ready |=> o_rescan_valid && $stable(o_rescan));
  assert property (i_upd_valid |-> upd_hit != '0 && upd_onehot != '0);
  assert property (i_claim_valid |-> claim_hit != '0);
  assert property (i_claim_valid && i_upd_valid |-> i_claim_file != i_upd.local_file);
  assert property ($onehot0(load_hit));

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_check
    summary_t                      cached;
    summary_t                      below;
    logic                          cached_lowest;
    logic     [FILES_PER_BANK-1:0] lower;

    assign cached = word_onehot(cw_r[f]);
    assign below = words_below(cw_r[f]);
    assign cached_lowest = |(summary_r[f] & cached) && !(|(summary_r[f] & below));
    assign lower = (FILES_PER_BANK'(1) << f) - FILES_PER_BANK'(1);

    // a known best is the cached bit of the lowest summary word
    assert property (o_best_known[f] && summary_r[f] == '0 |-> o_best_id[f] == '0);
    assert property (o_best_known[f] && summary_r[f] != '0 |-> cvalid_r[f]);
    assert property (cvalid_r[f] |-> o_best_known[f] && cached_lowest);
    assert property (cvalid_r[f] |-> o_best_id[f] == {cw_r[f], cbit_r[f]});
    assert property (!o_best_known[f] |-> !cvalid_r[f] && summary_r[f] != '0);

    // claims take a known, non-empty best
    assert property (claim_hit[f] |-> cvalid_r[f]);

    // at most one rescan outstanding
    assert property (load_hit[f] |-> !outstanding_r[f]);
    assert property (upd_hit[f] && i_upd.rescan |-> outstanding_r[f]);
    assert property (o_rescan_valid && o_rescan.local_file == LOCAL_W'(f) |-> outstanding_r[f]);

    // rescans only for a file whose best is unknown
    assert property (load_hit[f] |=> !o_best_known[f]);

    // registered need and pick order
    assert property (need_r[f] == (!o_best_known[f] && !outstanding_r[f]));
    assert property (pick[f] == (need_r[f] && !upd_hit[f] && (need_r & ~upd_hit & lower) == '0));
  end
`endif

endmodule
