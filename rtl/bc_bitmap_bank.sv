module bc_bitmap_bank #(
    parameter  int BANK           = 0,
    parameter  int NUM_CORES      = 128,
    parameter  int FILES_PER_CORE = 4,
    parameter  int NUM_IDS        = 1024,
    parameter  int NUM_BANKS      = 8,
    localparam int NUM_FILES      = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / bc_pkg::WORD_BITS,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int ROWS_PER_BANK  = FILES_PER_BANK * WORDS_PER_FILE,
    localparam int BANK_BITS      = $clog2(NUM_BANKS)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_head_valid,
    input  bc_pkg::bank_op_t                                   i_head_op,
    output logic                                               o_head_pop,
    input  logic                                               i_rescan_valid,
    input  bc_pkg::rescan_req_t                                i_rescan,
    output logic                                               o_rescan_ready,
    input  logic                                               i_best_known  [FILES_PER_BANK],
    input  logic                    [        bc_pkg::ID_W-1:0] i_best_id     [FILES_PER_BANK],
    input  logic                    [        bc_pkg::ID_W-1:0] i_threshold   [FILES_PER_BANK],
    input  logic                                               i_deliver_en  [FILES_PER_BANK],
    output logic                                               o_claim_valid,
    output logic                    [     bc_pkg::LOCAL_W-1:0] o_claim_file,
    output logic                                               o_upd_valid,
    output bc_pkg::row_update_t                                o_upd,
    output logic                                               o_freg_valid,
    output bc_pkg::file_reg_write_t                            o_freg,
    output logic                                               o_resp_valid,
    output bc_pkg::bank_resp_t                                 o_resp,
    output logic                                               o_ecc_valid,
    output bc_pkg::ecc_event_t                                 o_ecc,
    input  logic                                               i_inject_valid,
    input  bc_pkg::ecc_inject_t                                i_inject,
    output logic                                               o_inject_taken,
    output logic                                               o_init_done,
    input  logic                                               i_wake,
    input  logic                    [bc_pkg::IDLE_LIMIT_W-1:0] i_idle_limit,
    output logic                                               o_gated,
    output logic                                               o_sram_read,
    output logic                                               o_sram_write,
    output logic                                               o_busy
);

  import bc_pkg::*;

  localparam int ADDR_W = ROWS_PER_BANK > 1 ? $clog2(ROWS_PER_BANK) : 1;
  localparam int WORD_SHIFT = $clog2(WORDS_PER_FILE);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  typedef enum logic [2:0] {
    MOD_NONE,
    MOD_OR_PEND,
    MOD_CLEAR_PEND,
    MOD_OR_EN,
    MOD_CLEAR_EN,
    MOD_WRITE_PEND,
    MOD_WRITE_EN
  } modify_e;

  typedef enum logic [1:0] {
    REPLY_NONE,
    REPLY_PEND,
    REPLY_EN
  } reply_e;

  typedef struct packed {
    logic has_row;
    logic rescan;
    logic freg;
    modify_e modify;
    reply_e reply;
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic [ROW_W-1:0] row;
    logic [DATA_W-1:0] mask;
    file_reg_e reg_sel;
    logic [TAG_W-1:0] tag;
    logic [SET_COUNT_W-1:0] sets;
  } op_info_t;

  typedef struct packed {
    op_info_t op;
    logic read;
    logic from_modify;
    logic from_write;
    logic from_capture;
    logic [DATA_W-1:0] capture_pend;
    logic [DATA_W-1:0] capture_en;
  } read_stage_t;

  typedef struct packed {
    op_info_t op;
    logic [DATA_W-1:0] pend;
    logic [DATA_W-1:0] en;
    logic [DATA_W-1:0] pend_keep;
    logic [DATA_W-1:0] pend_set;
    logic [DATA_W-1:0] en_keep;
    logic [DATA_W-1:0] en_set;
    ecc_kind_e pend_err;
    ecc_kind_e en_err;
  } modify_stage_t;

  typedef struct packed {
    logic has_row;
    logic rescan;
    logic freg;
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic [ROW_W-1:0] row;
    file_reg_e reg_sel;
    logic [ID_W-1:0] value;
    logic [SET_COUNT_W-1:0] sets;
    logic [DATA_W-1:0] pend;
    logic [DATA_W-1:0] en;
    logic [CHECK_W-1:0] pend_check;
    logic [CHECK_W-1:0] en_check;
    logic write;
    logic nonzero;
    logic multi;
    logic [BIT_W-1:0] best_bit;
    ecc_kind_e pend_err;
    ecc_kind_e en_err;
  } write_stage_t;

  function automatic logic [ROW_W-1:0] row_of(input logic [LOCAL_W-1:0] local_file,
                                              input logic [WORD_W-1:0] word);
    return ROW_W'(local_file) * ROW_W'(WORDS_PER_FILE) + ROW_W'(word);
  endfunction

  // ungated state
  logic                             init_done_r;
  logic          [      ADDR_W-1:0] init_row_r;
  logic                             sleep_r;
  logic                             sleep_nxt;
  logic                             awake_r;
  logic          [IDLE_LIMIT_W-1:0] idle_count_r;
  logic          [IDLE_LIMIT_W-1:0] idle_count_nxt;
  logic                             activity;
  logic                             wake_any;
  logic                             run;
  logic                             gclk;

  // pipeline registers
  logic                             read_valid_r;
  read_stage_t                      read_r;
  logic                             modify_valid_r;
  modify_stage_t                    modify_r;
  logic                             write_valid_r;
  write_stage_t                     write_r;
  logic                             resp_valid_r;
  bank_resp_t                       resp_r;

  // issue
  logic                             head_query;
  logic                             issue_rescan;
  logic          [     LOCAL_W-1:0] issue_local;
  logic                             file_known;
  logic          [        ID_W-1:0] file_best;
  logic          [        ID_W-1:0] file_threshold;
  logic                             file_deliver;
  logic                             deliverable;
  logic                             claim_take;
  op_info_t                         issue_op;
  logic                             match_read;
  logic                             match_modify;
  logic                             match_write;
  logic                             window_hit;
  logic          [      DATA_W-1:0] window_pend;
  logic          [      DATA_W-1:0] window_en;
  logic                             row_miss;
  logic          [       ROW_W-1:0] head_row;
  logic          [       ROW_W-1:0] rescan_row;
  logic                             head_in_read;
  logic                             head_in_modify;
  logic                             head_in_write;
  logic                             rescan_in_read;
  logic                             rescan_in_modify;
  logic                             rescan_in_write;
  logic                             window_valid       [WINDOW_ROWS];
  logic          [       ROW_W-1:0] window_row         [WINDOW_ROWS];
  logic                             need_read;
  logic                             query_ready;
  logic                             head_ready;
  logic                             claim_ready;
  logic                             write_now;
  logic                             file_busy;
  logic                             read_reply_busy;
  logic                             issue;
  logic                             enter_pipe;
  logic                             query_reply;
  logic          [      DATA_W-1:0] query_data;

  // read stage
  logic          [      DATA_W-1:0] sram_pend;
  logic          [      DATA_W-1:0] sram_en;
  ecc_kind_e                        sram_pend_kind;
  ecc_kind_e                        sram_en_kind;
  ecc_kind_e                        sram_pend_kind_raw;
  ecc_kind_e                        sram_en_kind_raw;
  logic          [      DATA_W-1:0] repaired_pend;
  logic          [      DATA_W-1:0] repaired_en;
  logic          [      DATA_W-1:0] source_pend;
  logic          [      DATA_W-1:0] source_en;
  logic                             read_reply;

  // modify stage
  logic          [      DATA_W-1:0] new_pend;
  logic          [      DATA_W-1:0] new_en;
  logic          [     CHECK_W-1:0] new_pend_check;
  logic          [     CHECK_W-1:0] new_en_check;
  logic                             scan_nonzero;
  logic                             scan_multi;
  logic          [       BIT_W-1:0] scan_index;
  logic                             row_changed;

  // sram port
  logic                             sram_ce;
  logic                             sram_access;
  logic                             sram_sleep;
  logic                             sram_we;
  logic          [      ADDR_W-1:0] sram_addr;
  logic          [    ROW_BITS-1:0] sram_wdata;
  logic          [    ROW_BITS-1:0] sram_rdata;
  logic          [    ROW_BITS-1:0] inject_mask;

  // clock gate and light sleep
  assign wake_any = i_wake || i_head_valid || i_rescan_valid;
  assign activity = wake_any || read_valid_r || modify_valid_r || write_valid_r || resp_valid_r
      || !init_done_r;
  assign o_busy = activity;

  always_comb begin
    idle_count_nxt = idle_count_r;
    if (activity) idle_count_nxt = '0;
    else if (idle_count_r != '1) idle_count_nxt = idle_count_r + 1'b1;
  end

  always_comb begin
    sleep_nxt = sleep_r;
    if (wake_any) sleep_nxt = 1'b0;
    else if (!activity && i_idle_limit != '0 && {1'b0, idle_count_r} + 1'b1 >= {1'b0, i_idle_limit})
      sleep_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleep_r      <= 1'b0;
      awake_r      <= 1'b0;
      idle_count_r <= '0;
    end else begin
      sleep_r      <= sleep_nxt;
      awake_r      <= !sleep_r;
      idle_count_r <= idle_count_nxt;
    end
  end

  // the sram takes no access in the cycle after light sleep ends, so awake_r
  // holds issue off for that cycle
  assign run = init_done_r && !sleep_r && awake_r;
  assign o_gated = sleep_r;

  // reset opens the gate so the gated flops see a one-cycle reset
  bc_clock_gate clock_gate (
      .i_clk    (i_clk),
      .i_en     (!sleep_r || !i_rst_n),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // initialization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r && awake_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == ADDR_W'(ROWS_PER_BANK - 1)) init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // The threshold compare runs for every file in parallel with the head's file
  // select, so a claim's decision waits only for the select.
  logic [FILES_PER_BANK-1:0] file_deliverable;
  logic [FILES_PER_BANK-1:0] head_file;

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
      .i_clk          (gclk),
      .i_rst_n        (i_rst_n),
      .i_lookup_select(window_select),
      .o_hit          (window_hit),
      .o_hit_pend     (window_pend),
      .o_hit_en       (window_en),
      .o_entry_valid  (window_valid),
      .o_entry_row    (window_row),
      .i_fill_valid   (write_valid_r && write_r.has_row),
      .i_fill_row     (write_r.row),
      .i_fill_pend    (write_r.pend),
      .i_fill_en      (write_r.en)
  );

  // The row of a claim comes from the late selected best identity, so every
  // candidate row is looked up on its own from flops and the issue only picks
  // one of the results.
  assign head_row = row_of(i_head_op.local_file, i_head_op.word);
  assign rescan_row = row_of(i_rescan.local_file, i_rescan.word);

  assign head_in_read = read_valid_r && read_r.op.has_row && read_r.op.row == head_row;
  assign head_in_modify = modify_valid_r && modify_r.op.has_row && modify_r.op.row == head_row;
  assign head_in_write = write_valid_r && write_r.has_row && write_r.row == head_row;
  assign rescan_in_read = read_valid_r && read_r.op.has_row && read_r.op.row == rescan_row;
  assign rescan_in_modify = modify_valid_r && modify_r.op.has_row && modify_r.op.row == rescan_row;
  assign rescan_in_write = write_valid_r && write_r.has_row && write_r.row == rescan_row;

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
  assign write_now = write_valid_r && write_r.write;

  // claim interlock
  assign file_busy = (read_valid_r && read_r.op.local_file == issue_local)
      || (modify_valid_r && modify_r.op.local_file == issue_local)
      || (write_valid_r && write_r.local_file == issue_local);
  assign read_reply_busy = read_valid_r && read_r.op.reply != REPLY_NONE;

  // A query has a row only when it is a claim that takes an identity, so its
  // port check uses claim_take instead of need_read. The head's file state then
  // reaches only the last gates of the issue and claim decisions.
  assign query_ready = file_known && !file_busy && !read_reply_busy
      && !(claim_take && row_miss && write_now);
  assign head_ready = head_query ? query_ready : !(need_read && write_now);
  assign claim_ready = !file_busy && !read_reply_busy && !(row_miss && write_now);

  assign o_rescan_ready = run && issue_rescan && !(need_read && write_now);
  assign o_head_pop = run && !issue_rescan && i_head_valid && head_ready;
  assign o_claim_valid = run && !issue_rescan && i_head_valid && claim_ready && claim_take;
  assign issue = o_rescan_ready || o_head_pop;
  assign o_claim_file = i_head_op.local_file;
  assign enter_pipe = issue && (issue_op.has_row || issue_op.freg);
  assign query_reply = o_head_pop && head_query;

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

  always_ff @(posedge gclk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= enter_pipe;
  end

  // The read stage loads in every cycle and read_valid_r alone marks it. An
  // enable from the issue decision on these flops missed the clock.
  always_ff @(posedge gclk) begin
    read_r.op           <= issue_op;
    read_r.read         <= need_read;
    read_r.from_modify  <= match_read;
    read_r.from_write   <= match_modify;
    read_r.from_capture <= match_write || window_hit;
    read_r.capture_pend <= match_write ? write_r.pend : window_pend;
    read_r.capture_en   <= match_write ? write_r.en : window_en;
  end

  // read stage: correct, repair, take the youngest copy
  bc_ecc_dec pend_decoder (
      .i_data (sram_rdata[DATA_W-1:0]),
      .i_check(sram_rdata[CODE_W-1:DATA_W]),
      .o_data (sram_pend),
      .o_kind (sram_pend_kind_raw)
  );

  bc_ecc_dec en_decoder (
      .i_data (sram_rdata[CODE_W+DATA_W-1:CODE_W]),
      .i_check(sram_rdata[ROW_BITS-1:CODE_W+DATA_W]),
      .o_data (sram_en),
      .o_kind (sram_en_kind_raw)
  );

  assign sram_pend_kind = read_r.read ? sram_pend_kind_raw : ECC_NONE;
  assign sram_en_kind   = read_r.read ? sram_en_kind_raw : ECC_NONE;

  // an uncorrectable pending word comes back all ones so nothing is lost, and
  // an uncorrectable enable word all zeros so nothing storms
  always_comb begin
    repaired_pend = sram_pend;
    repaired_en   = sram_en;
    if (sram_pend_kind_raw == ECC_DOUBLE) begin
      repaired_pend = '1;
      if (read_r.op.word == '0) repaired_pend[0] = 1'b0;
    end
    if (sram_en_kind_raw == ECC_DOUBLE) repaired_en = '0;
  end

  always_comb begin
    if (read_r.from_modify) begin
      source_pend = new_pend;
      source_en   = new_en;
    end else if (read_r.from_write) begin
      source_pend = write_r.pend;
      source_en   = write_r.en;
    end else if (read_r.from_capture) begin
      source_pend = read_r.capture_pend;
      source_en   = read_r.capture_en;
    end else begin
      source_pend = repaired_pend;
      source_en   = repaired_en;
    end
  end

  assign read_reply = read_valid_r && read_r.op.reply != REPLY_NONE;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) modify_valid_r <= 1'b0;
    else modify_valid_r <= read_valid_r;
  end

  // The operation becomes keep and set masks in the read stage, so the modify
  // stage is one AND-OR ahead of the word scan and its kind decode does not fan
  // out to 128 bits there.
  logic [DATA_W-1:0] pend_keep;
  logic [DATA_W-1:0] pend_set;
  logic [DATA_W-1:0] en_keep;
  logic [DATA_W-1:0] en_set;

  always_comb begin
    pend_keep = '1;
    pend_set  = '0;
    en_keep   = '1;
    en_set    = '0;
    unique case (read_r.op.modify)
      MOD_OR_PEND:    pend_set = read_r.op.mask;
      MOD_CLEAR_PEND: pend_keep = ~read_r.op.mask;
      MOD_OR_EN:      en_set = read_r.op.mask;
      MOD_CLEAR_EN:   en_keep = ~read_r.op.mask;
      MOD_WRITE_PEND: begin
        pend_keep = '0;
        pend_set  = read_r.op.mask;
      end
      MOD_WRITE_EN: begin
        en_keep = '0;
        en_set  = read_r.op.mask;
      end
      default:        ;
    endcase
    if (read_r.op.word == '0) begin
      pend_keep[0] = 1'b0;
      pend_set[0]  = 1'b0;
      en_keep[0]   = 1'b0;
      en_set[0]    = 1'b0;
    end
  end

  always_ff @(posedge gclk) begin
    if (read_valid_r) begin
      modify_r.op        <= read_r.op;
      modify_r.pend      <= source_pend;
      modify_r.en        <= source_en;
      modify_r.pend_keep <= pend_keep;
      modify_r.pend_set  <= pend_set;
      modify_r.en_keep   <= en_keep;
      modify_r.en_set    <= en_set;
      modify_r.pend_err  <= sram_pend_kind;
      modify_r.en_err    <= sram_en_kind;
    end
  end

  // modify stage
  assign new_pend = (modify_r.pend & modify_r.pend_keep) | modify_r.pend_set;
  assign new_en   = (modify_r.en & modify_r.en_keep) | modify_r.en_set;

  bc_word_scan scan (
      .i_bits   (new_pend & new_en),
      .o_nonzero(scan_nonzero),
      .o_multi  (scan_multi),
      .o_index  (scan_index)
  );

  bc_ecc_enc pend_encoder (
      .i_data (new_pend),
      .o_check(new_pend_check)
  );

  bc_ecc_enc en_encoder (
      .i_data (new_en),
      .o_check(new_en_check)
  );

  assign row_changed = new_pend != modify_r.pend || new_en != modify_r.en;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) write_valid_r <= 1'b0;
    else write_valid_r <= modify_valid_r;
  end

  always_ff @(posedge gclk) begin
    if (modify_valid_r) begin
      write_r.has_row <= modify_r.op.has_row;
      write_r.rescan <= modify_r.op.rescan;
      write_r.freg <= modify_r.op.freg;
      write_r.local_file <= modify_r.op.local_file;
      write_r.word <= modify_r.op.word;
      write_r.row <= modify_r.op.row;
      write_r.reg_sel <= modify_r.op.reg_sel;
      write_r.value <= modify_r.op.mask[ID_W-1:0];
      write_r.sets <= modify_r.op.sets;
      write_r.pend <= new_pend;
      write_r.en <= new_en;
      write_r.pend_check <= new_pend_check;
      write_r.en_check <= new_en_check;
      write_r.write      <= modify_r.op.has_row && (row_changed || modify_r.pend_err != ECC_NONE
          || modify_r.en_err != ECC_NONE);
      write_r.nonzero <= scan_nonzero;
      write_r.multi <= scan_multi;
      write_r.best_bit <= scan_index;
      write_r.pend_err <= modify_r.pend_err;
      write_r.en_err <= modify_r.en_err;
    end
  end

  // write stage outputs
  assign o_upd_valid = write_valid_r && write_r.has_row;
  assign o_upd = '{
          local_file: write_r.local_file,
          word: write_r.word,
          nonzero: write_r.nonzero,
          multi: write_r.multi,
          best_bit: write_r.best_bit,
          rescan: write_r.rescan,
          sets: write_r.sets
      };
  assign o_freg_valid = write_valid_r && write_r.freg;
  assign o_freg = '{
          local_file: write_r.local_file,
          reg_sel: write_r.reg_sel,
          value: write_r.value
      };
  assign o_ecc_valid = write_valid_r && (write_r.pend_err != ECC_NONE || write_r.en_err != ECC_NONE);
  assign o_ecc = '{row: write_r.row, pend_kind: write_r.pend_err, en_kind: write_r.en_err};

  // responses
  always_ff @(posedge gclk) begin
    if (!i_rst_n) resp_valid_r <= 1'b0;
    else resp_valid_r <= query_reply || read_reply;
  end

  always_ff @(posedge gclk) begin
    if (read_reply) begin
      resp_r.tag  <= read_r.op.tag;
      resp_r.data <= read_r.op.reply == REPLY_EN ? source_en : source_pend;
    end else if (query_reply) begin
      resp_r.tag  <= i_head_op.tag;
      resp_r.data <= query_data;
    end
  end

  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;

  // sram port: initialization, then the write stage, then the issue read
  always_comb begin
    for (int b = 0; b < ROW_BITS; b++) begin
      inject_mask[b] = i_inject.first_bit == 8'(b) || (i_inject.two_bits && i_inject.second_bit == 8'(b));
    end
  end

  assign o_inject_taken = write_now && i_inject_valid;
  assign o_sram_write = write_now;
  assign o_sram_read = issue && need_read;

  always_comb begin
    sram_ce    = 1'b0;
    sram_we    = 1'b0;
    sram_addr  = issue_op.row[ADDR_W-1:0];
    sram_wdata = {write_r.en_check, write_r.en, write_r.pend_check, write_r.pend};
    if (!init_done_r) begin
      sram_ce    = awake_r;
      sram_we    = 1'b1;
      sram_addr  = init_row_r;
      sram_wdata = '0;
    end else if (write_now) begin
      sram_ce   = 1'b1;
      sram_we   = 1'b1;
      sram_addr = write_r.row[ADDR_W-1:0];
      if (i_inject_valid) sram_wdata = sram_wdata ^ inject_mask;
    end else if (o_sram_read) begin
      sram_ce = 1'b1;
    end
  end

  // The bank's own flops may hold anything until the first clock edge in reset,
  // so the macro gets no access and no sleep while the reset is asserted.
  assign sram_access = sram_ce && i_rst_n;
  assign sram_sleep  = sleep_r && i_rst_n;

  bc_sram_1rw #(
      .DEPTH(ROWS_PER_BANK),
      .WIDTH(ROW_BITS)
  ) sram (
      .i_clk  (gclk),
      .i_ce   (sram_access),
      .i_we   (sram_we),
      .i_addr (sram_addr),
      .i_wdata(sram_wdata),
      .o_rdata(sram_rdata),
      .i_sleep(sram_sleep)
  );

`ifndef SYNTHESIS
  // handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rescan_ready |-> i_rescan_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_head_pop && o_rescan_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_valid |-> o_head_pop);

  // nothing issues before initialization or while the sram sleeps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> init_done_r && !sleep_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sleep_r |-> !sram_ce);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sleep_r |-> !(read_valid_r || modify_valid_r || write_valid_r || resp_valid_r));

  // one sram access a cycle and no read under a write
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sram_read && write_now));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sram_write |-> init_done_r);

  // a row takes exactly one source
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && read_r.op.has_row |->
          $onehot(
      {read_r.read, read_r.from_modify || read_r.from_write || read_r.from_capture}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && read_r.from_modify |-> modify_valid_r && modify_r.op.row == read_r.op.row);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && read_r.from_write |-> write_valid_r && write_r.row == read_r.op.row);

  // the picked lookups agree with a lookup of the issuing row
  logic [WINDOW_ROWS-1:0] issue_entry;
  always_comb begin
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      issue_entry[e] = window_valid[e] && window_row[e] == issue_op.row;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_op.has_row |-> window_select == issue_entry
          && match_read == (read_valid_r && read_r.op.has_row && read_r.op.row == issue_op.row)
          && match_modify == (modify_valid_r && modify_r.op.has_row
              && modify_r.op.row == issue_op.row)
          && match_write == (write_valid_r && write_r.has_row && write_r.row == issue_op.row));

  // claims see no operation of their file in flight
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_pop && head_query |-> !file_busy && file_known);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(query_reply && read_reply));

  // operations name rows of this bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enter_pipe |-> int'(issue_op.local_file) < FILES_PER_BANK
          && (!issue_op.has_row || int'(issue_op.word) < WORDS_PER_FILE));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_taken |-> o_sram_write);
`endif

endmodule
