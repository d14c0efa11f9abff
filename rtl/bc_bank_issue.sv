module bc_bank_issue
  import bc_pkg::*;
  import bc_bank_pkg::*;
#(
    parameter  int BANK           = 0,
    parameter  int NUM_CORES      = 128,
    parameter  int FILES_PER_CORE = 4,
    parameter  int NUM_IDS        = 1024,
    parameter  int NUM_BANKS      = 8,
    localparam int NUM_FILES      = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / WORD_BITS,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int BANK_BITS      = $clog2(NUM_BANKS)
) (
    input  logic                      i_clk,
    input  logic                      i_gclk,
    input  logic                      i_rst_n,
    input  logic                      i_run,
    input  logic                      i_head_valid,
    input  bank_op_t                  i_head_op,
    output logic                      o_head_pop,
    input  logic                      i_rescan_valid,
    input  rescan_req_t               i_rescan,
    output logic                      o_rescan_ready,
    input  logic                      i_best_known  [FILES_PER_BANK],
    input  logic        [   ID_W-1:0] i_best_id     [FILES_PER_BANK],
    input  logic        [   ID_W-1:0] i_threshold   [FILES_PER_BANK],
    input  logic                      i_deliver_en  [FILES_PER_BANK],
    output logic                      o_claim_valid,
    output logic        [LOCAL_W-1:0] o_claim_file,
    input  flight_t                   i_read_stage,
    input  flight_t                   i_modify_stage,
    input  flight_t                   i_write_stage,
    input  logic                      i_read_reply,
    input  logic        [ DATA_W-1:0] i_write_pend,
    input  logic        [ DATA_W-1:0] i_write_en,
    input  logic                      i_sram_write,
    output logic                      o_sram_read,
    output logic                      o_enter,
    output read_stage_t               o_read_load,
    output logic                      o_query_reply,
    output logic        [  TAG_W-1:0] o_query_tag,
    output logic        [ DATA_W-1:0] o_query_data
);

  localparam int WORD_SHIFT = $clog2(WORDS_PER_FILE);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  function automatic logic [ROW_W-1:0] row_of(input logic [LOCAL_W-1:0] local_file,
                                              input logic [WORD_W-1:0] word);
    return ROW_W'(local_file) * ROW_W'(WORDS_PER_FILE) + ROW_W'(word);
  endfunction

  logic                          head_query;
  logic                          issue_rescan;
  logic     [       LOCAL_W-1:0] issue_local;
  logic                          file_known;
  logic     [          ID_W-1:0] file_best;
  logic     [          ID_W-1:0] file_threshold;
  logic                          file_deliver;
  logic                          deliverable;
  logic                          claim_take;
  op_info_t                      issue_op;
  logic                          match_read;
  logic                          match_modify;
  logic                          match_write;
  logic                          window_hit;
  logic     [        DATA_W-1:0] window_pend;
  logic     [        DATA_W-1:0] window_en;
  logic                          row_miss;
  logic     [         ROW_W-1:0] head_row;
  logic     [         ROW_W-1:0] rescan_row;
  logic                          head_in_read;
  logic                          head_in_modify;
  logic                          head_in_write;
  logic                          rescan_in_read;
  logic                          rescan_in_modify;
  logic                          rescan_in_write;
  logic                          window_valid     [WINDOW_ROWS];
  logic     [         ROW_W-1:0] window_row       [WINDOW_ROWS];
  logic                          need_read;
  logic                          query_ready;
  logic                          head_ready;
  logic                          claim_ready;
  logic                          file_busy;
  logic                          issue;
  logic                          enter_pipe;
  logic                          query_reply;
  logic     [        DATA_W-1:0] query_data;

  // The threshold compare runs for every file in parallel with the head's file
  // select, so a claim's decision waits only for the select.
  logic     [FILES_PER_BANK-1:0] file_deliverable;
  logic     [FILES_PER_BANK-1:0] head_file;

  for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_file
    assign file_deliverable[f] = i_best_known[f] && i_best_id[f] != '0 && i_deliver_en[f]
        && (i_threshold[f] == '0 || i_best_id[f] < i_threshold[f]);
  end

  // file state of the head, as a one-hot AND-OR select
  always_comb begin
    file_known     = 1'b0;
    file_best      = '0;
    file_threshold = '0;
    file_deliver   = 1'b0;
    deliverable    = 1'b0;
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      head_file[f]   = i_head_op.local_file == LOCAL_W'(f);
      file_known     = file_known | (i_best_known[f] && head_file[f]);
      file_best      = file_best | (i_best_id[f] & {ID_W{head_file[f]}});
      file_threshold = file_threshold | (i_threshold[f] & {ID_W{head_file[f]}});
      file_deliver   = file_deliver | (i_deliver_en[f] && head_file[f]);
      deliverable    = deliverable | (file_deliverable[f] && head_file[f]);
    end
  end
  assign head_query   = i_head_op.kind inside {OP_CLAIM, OP_TOP, OP_REG_READ};
  assign claim_take   = i_head_op.kind == OP_CLAIM && deliverable;
  assign issue_rescan = i_rescan_valid;
  assign issue_local  = issue_rescan ? i_rescan.local_file : i_head_op.local_file;

  // decode the candidate
  always_comb begin
    issue_op            = '0;
    issue_op.local_file = issue_local;
    issue_op.tag        = i_head_op.tag;
    issue_op.reg_sel    = i_head_op.reg_sel;
    issue_op.mask       = i_head_op.data;
    issue_op.word       = i_head_op.word;
    issue_op.modify     = MOD_NONE;
    issue_op.reply      = REPLY_NONE;
    if (issue_rescan) begin
      issue_op.has_row = 1'b1;
      issue_op.rescan  = 1'b1;
      issue_op.word    = i_rescan.word;
    end else begin
      issue_op.has_row = 1'b1;
      unique case (i_head_op.kind)
        OP_SET: begin
          issue_op.modify = MOD_OR_PEND;
          issue_op.sets   = i_head_op.sets;
        end
        OP_CLEAR:      issue_op.modify = MOD_CLEAR_PEND;
        OP_SET_EN:     issue_op.modify = MOD_OR_EN;
        OP_CLEAR_EN:   issue_op.modify = MOD_CLEAR_EN;
        OP_WRITE_PEND: issue_op.modify = MOD_WRITE_PEND;
        OP_WRITE_EN:   issue_op.modify = MOD_WRITE_EN;
        OP_READ_PEND:  issue_op.reply = REPLY_PEND;
        OP_READ_EN:    issue_op.reply = REPLY_EN;
        OP_TAKE_PEND: begin
          issue_op.modify = MOD_WRITE_PEND;
          issue_op.reply  = REPLY_PEND;
          issue_op.mask   = '0;
        end
        OP_CLAIM: begin
          issue_op.has_row = claim_take;
          issue_op.modify  = MOD_CLEAR_PEND;
          issue_op.word    = file_best[ID_W-1:BIT_W];
          issue_op.mask    = DATA_W'(1) << file_best[BIT_W-1:0];
        end
        OP_REG_WRITE: begin
          issue_op.has_row = 1'b0;
          issue_op.freg = 1'b1;
          issue_op.mask    = i_head_op.reg_sel == FREG_THRESHOLD
              ? DATA_W'(i_head_op.data[ID_W-1:0]) : DATA_W'(i_head_op.data[0]);
        end
        default:       issue_op.has_row = 1'b0;
      endcase
    end
    issue_op.row = row_of(issue_op.local_file, issue_op.word);
  end

  // forwarding lookup
  logic [WINDOW_ROWS-1:0] head_entry;
  logic [WINDOW_ROWS-1:0] rescan_entry;
  logic [WINDOW_ROWS-1:0] claim_entry;
  logic [WINDOW_ROWS-1:0] window_select;

  bc_bank_window window (
      .i_clk          (i_gclk),
      .i_rst_n        (i_rst_n),
      .i_lookup_select(window_select),
      .o_hit          (window_hit),
      .o_hit_pend     (window_pend),
      .o_hit_en       (window_en),
      .o_entry_valid  (window_valid),
      .o_entry_row    (window_row),
      .i_fill_valid   (i_write_stage.valid && i_write_stage.has_row),
      .i_fill_row     (i_write_stage.row),
      .i_fill_pend    (i_write_pend),
      .i_fill_en      (i_write_en)
  );

  // The row of a claim comes from the late selected best identity, so every
  // candidate row is looked up on its own from flops and the issue only picks
  // one of the results.
  assign head_row = row_of(i_head_op.local_file, i_head_op.word);
  assign rescan_row = row_of(i_rescan.local_file, i_rescan.word);

  assign head_in_read = i_read_stage.valid && i_read_stage.has_row && i_read_stage.row == head_row;
  assign head_in_modify = i_modify_stage.valid && i_modify_stage.has_row
      && i_modify_stage.row == head_row;
  assign head_in_write = i_write_stage.valid && i_write_stage.has_row
      && i_write_stage.row == head_row;
  assign rescan_in_read = i_read_stage.valid && i_read_stage.has_row
      && i_read_stage.row == rescan_row;
  assign rescan_in_modify = i_modify_stage.valid && i_modify_stage.has_row
      && i_modify_stage.row == rescan_row;
  assign rescan_in_write = i_write_stage.valid && i_write_stage.has_row
      && i_write_stage.row == rescan_row;

  if (WORDS_PER_FILE != 1 << WORD_SHIFT) begin : g_words_check
    $error("a file must have a power-of-two number of words");
  end

  // Each window entry takes the best word of its own file for the claim
  // compare, so no selection by the head's file comes before it.
  always_comb begin
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      logic [LOCAL_W-1:0] entry_file;
      logic [ WORD_W-1:0] entry_best_word;
      entry_file = LOCAL_W'(window_row[e] >> WORD_SHIFT);
      entry_best_word = '0;
      for (int f = 0; f < FILES_PER_BANK; f++) begin
        if (entry_file == LOCAL_W'(f)) entry_best_word |= i_best_id[f][ID_W-1:BIT_W];
      end
      head_entry[e] = window_valid[e] && window_row[e] == head_row;
      rescan_entry[e] = window_valid[e] && window_row[e] == rescan_row;
      claim_entry[e] = window_valid[e] &&
          window_row[e] == row_of(i_head_op.local_file, entry_best_word);
    end
  end

  // A claim issues only with no row of its file in flight, so the window is its
  // only source.
  assign match_read = issue_rescan ? rescan_in_read : !head_query && head_in_read;
  assign match_modify = issue_rescan ? rescan_in_modify : !head_query && head_in_modify;
  assign match_write = issue_rescan ? rescan_in_write : !head_query && head_in_write;
  assign window_select = issue_rescan ? rescan_entry : head_query ? claim_entry : head_entry;
  assign row_miss = !(match_read || match_modify || match_write || window_hit);
  assign need_read = issue_op.has_row && row_miss;

  // claim interlock
  assign file_busy = (i_read_stage.valid && i_read_stage.local_file == issue_local)
      || (i_modify_stage.valid && i_modify_stage.local_file == issue_local)
      || (i_write_stage.valid && i_write_stage.local_file == issue_local);

  // A query has a row only when it is a claim that takes an identity, so its
  // port check uses claim_take instead of need_read. The head's file state then
  // reaches only the last gates of the issue and claim decisions.
  assign query_ready = file_known && !file_busy && !i_read_reply
      && !(claim_take && row_miss && i_sram_write);
  assign head_ready = head_query ? query_ready : !(need_read && i_sram_write);
  assign claim_ready = !file_busy && !i_read_reply && !(row_miss && i_sram_write);

  assign o_rescan_ready = i_run && issue_rescan && !(need_read && i_sram_write);
  assign o_head_pop = i_run && !issue_rescan && i_head_valid && head_ready;
  assign o_claim_valid = i_run && !issue_rescan && i_head_valid && claim_ready && claim_take;
  assign issue = o_rescan_ready || o_head_pop;
  assign o_claim_file = i_head_op.local_file;
  assign enter_pipe = issue && (issue_op.has_row || issue_op.freg);
  assign query_reply = o_head_pop && head_query;
  assign o_sram_read = issue && need_read;

  always_comb begin
    query_data = '0;
    if (i_head_op.kind == OP_REG_READ) begin
      if (i_head_op.reg_sel == FREG_THRESHOLD) query_data = DATA_W'(file_threshold);
      else query_data = DATA_W'(file_deliver);
    end else if (deliverable) begin
      query_data[CLAIM_FILE_LSB+:FILE_W] = file_of(BANK_ID, i_head_op.local_file, BANK_BITS);
      query_data[CLAIM_ID_LSB+:ID_W]     = file_best;
    end
  end

  assign o_query_reply = query_reply;
  assign o_query_tag = i_head_op.tag;
  assign o_query_data = query_data;

  // read stage load
  assign o_enter = enter_pipe;
  assign o_read_load = '{
          op: issue_op,
          read: need_read,
          from_modify: match_read,
          from_write: match_modify,
          from_capture: match_write || window_hit,
          capture_pend: match_write ? i_write_pend : window_pend,
          capture_en: match_write ? i_write_en : window_en
      };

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

  // handshakes
  assert property (o_head_pop |-> i_head_valid);
  assert property (o_rescan_ready |-> i_rescan_valid);
  assert property (!(o_head_pop && o_rescan_ready));
  assert property (o_claim_valid |-> o_head_pop);

  // the picked lookups agree with a lookup of the issuing row
  logic [WINDOW_ROWS-1:0] issue_entry;
  always_comb begin
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      issue_entry[e] = window_valid[e] && window_row[e] == issue_op.row;
    end
  end

  assert property (issue && issue_op.has_row |-> window_select == issue_entry
          && match_read == (i_read_stage.valid && i_read_stage.has_row
              && i_read_stage.row == issue_op.row)
          && match_modify == (i_modify_stage.valid && i_modify_stage.has_row
              && i_modify_stage.row == issue_op.row)
          && match_write == (i_write_stage.valid && i_write_stage.has_row
              && i_write_stage.row == issue_op.row));

  // claims see no operation of their file in flight
  assert property (o_head_pop && head_query |-> !file_busy && file_known);

  // operations name rows of this bank
  assert property (enter_pipe |-> int'(issue_op.local_file) < FILES_PER_BANK
          && (!issue_op.has_row || int'(issue_op.word) < WORDS_PER_FILE));

  // youngest copy of an issuing row
  logic take_read;
  logic take_modify;
  logic take_write;
  logic take_window;
  logic set_issue;

  assign take_read = enter_pipe && issue_op.has_row && match_read;
  assign take_modify = enter_pipe && issue_op.has_row && !match_read && match_modify;
  assign take_write = enter_pipe && issue_op.has_row && !match_read && !match_modify && match_write;
  assign take_window = enter_pipe && issue_op.has_row && !match_read && !match_modify
      && !match_write && window_hit;
  assign set_issue = issue_op.sets != '0;

  // An entry counts as corrected from a fill by a write stage that carried a
  // single-bit error until its next fill. The fill target is known only inside
  // the window, so the entry is found by its row in the cycle after the fill.
  logic                   fill_valid_r;
  logic                   fill_corrected_r;
  logic [      ROW_W-1:0] fill_row_r;
  logic [WINDOW_ROWS-1:0] entry_corrected_r;
  logic [WINDOW_ROWS-1:0] entry_corrected;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_corrected_r <= 1'b0;
      fill_row_r <= '0;
    end else begin
      fill_valid_r <= i_write_stage.valid && i_write_stage.has_row;
      fill_corrected_r <= i_write_stage.corrected;
      fill_row_r <= i_write_stage.row;
    end
  end

  always_comb begin
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      entry_corrected[e] = entry_corrected_r[e];
      if (fill_valid_r && window_valid[e] && window_row[e] == fill_row_r)
        entry_corrected[e] = fill_corrected_r;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) entry_corrected_r <= '0;
    else entry_corrected_r <= entry_corrected;
  end

  // back-to-back sets to one row in each stage
  cp_set_on_set_read :
  cover property (take_read && set_issue && i_read_stage.set);
  cp_set_on_set_modify :
  cover property (take_modify && set_issue && i_modify_stage.set);
  cp_set_on_set_write :
  cover property (take_write && set_issue && i_write_stage.set);

  // corrected rows under forwarding, by source
  cp_ecc_forward_read :
  cover property (take_read && i_read_stage.corrected);
  cp_ecc_forward_modify :
  cover property (take_modify && i_modify_stage.corrected);
  cp_ecc_forward_write :
  cover property (take_write && i_write_stage.corrected);
  cp_ecc_forward_window :
  cover property (take_window && |(window_select & entry_corrected));

  // Window hits by entry. Coverage merges the points of a generate loop into
  // one, so each entry has a line of its own.
  if (WINDOW_ROWS != 4) begin : g_window_cover_check
    $error("the window cover points name four entries");
  end

  cp_window_hit_0 :
  cover property (take_window && window_valid[0] && window_select[0]);
  cp_window_hit_1 :
  cover property (take_window && window_valid[1] && window_select[1]);
  cp_window_hit_2 :
  cover property (take_window && window_valid[2] && window_select[2]);
  cp_window_hit_3 :
  cover property (take_window && window_valid[3] && window_select[3]);
`endif

endmodule
