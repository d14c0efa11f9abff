module bc_proof_checker
  import bc_pkg::*;
  import bc_bank_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int QUEUE_DEPTH = 8,
    parameter int WATCH_BANK = -1,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      push_valid      [NUM_BANKS],
    input bank_op_t                  push_op         [NUM_BANKS],
    input logic                      push_ready      [NUM_BANKS],
    input logic                      queue_empty     [NUM_BANKS],
    input logic                      bank_resp_valid [NUM_BANKS],
    input bank_resp_t                bank_resp       [NUM_BANKS],
    input logic                      mod_cfg_valid   [NUM_BANKS],
    input cfg_req_t                  cfg_req,
    input logic                      inject_valid    [NUM_BANKS],
    input ecc_inject_t               inject,
    input logic                      slot_write_valid[NUM_BANKS],
    input logic [FILES_PER_BANK-1:0] freeze          [NUM_BANKS],
    input logic [     NUM_FILES-1:0] o_irq,
    input logic [        FILE_W-1:0] i_free_file,
    input logic [          ID_W-1:0] i_free_id,
    input logic                  i_free_pick
);

  localparam int WORDS = NUM_IDS / WORD_BITS;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int ID_BITS = $clog2(NUM_IDS);
  // up to FILES_PER_BANK - 1 line changes of other files may be sent first
  localparam int LINE_WAIT = 16 + NUM_FILES / NUM_BANKS - 1;
  localparam int QUIET_W = $clog2(LINE_WAIT + 1);

  // watched file and identity
  // A proof takes both from i_free_file and i_free_id, which its harness
  // keeps constant. A test takes them from the
  // plusargs proof_file and proof_id, or else the file from the first
  // operation queued after reset and the identity from the lowest bit of the
  // first set queued for that file.
  logic [FILE_W-1:0] watch_file;
  logic [  ID_W-1:0] watch_id;
  logic              watch_file_known;
  logic              watch_id_known;

  logic [BANK_W-1:0] watch_bank;
  logic [LOCAL_W-1:0] watch_local;
  logic [WORD_W-1:0] watch_word;
  logic [BIT_W-1:0] watch_bit;

  assign watch_bank  = file_bank(watch_file, BANK_BITS);
  assign watch_local = file_local(watch_file, BANK_BITS);
  assign watch_word  = WORD_W'(watch_id >> BIT_W);
  assign watch_bit   = watch_id[BIT_W-1:0];

  // operations queued for the watched file
  logic     watch_push;
  bank_op_t watch_op;
  logic     bank_push;
  logic     bank_queue_empty;
  logic     watch_resp_valid;
  bank_resp_t watch_resp;

  always_comb begin
    watch_push       = 1'b0;
    watch_op         = '0;
    bank_push        = 1'b0;
    bank_queue_empty = 1'b1;
    watch_resp_valid = 1'b0;
    watch_resp       = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (BANK_W'(b) == watch_bank) begin
        bank_push        = push_valid[b] && push_ready[b];
        bank_queue_empty = queue_empty[b];
        watch_push       = bank_push && push_op[b].local_file == watch_local;
        watch_op         = push_op[b];
        watch_resp_valid = bank_resp_valid[b];
        watch_resp       = bank_resp[b];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (32'(i_free_file) < NUM_FILES);
    assume (i_free_id != '0 && 32'(i_free_id) < NUM_IDS);
  end

  assign watch_file       = i_free_file;
  assign watch_id         = i_free_id;
  assign watch_file_known = 1'b1;
  assign watch_id_known   = 1'b1;
`else
  int unsigned plus_file;
  int unsigned plus_id;
  logic        plus_file_given;
  logic        plus_id_given;
  logic [FILE_W-1:0] first_file_r;
  logic [  ID_W-1:0] first_id_r;
  logic              first_file_known_r;
  logic              first_id_known_r;
  logic [FILE_W-1:0] push_file;
  logic              any_push;
  logic [  ID_W-1:0] lowest_id;
  logic              lowest_found;

  initial begin
    plus_file_given = $value$plusargs("proof_file=%d", plus_file);
    plus_id_given   = $value$plusargs("proof_id=%d", plus_id);
  end

  always_comb begin
    any_push  = 1'b0;
    push_file = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (push_valid[b] && push_ready[b]) begin
        any_push  = 1'b1;
        push_file = file_of(BANK_W'(b), push_op[b].local_file, BANK_BITS);
      end
    end
  end

  always_comb begin
    lowest_id    = '0;
    lowest_found = 1'b0;
    for (int bit_index = WORD_BITS - 1; bit_index >= 0; bit_index--) begin
      if (watch_op.data[bit_index] && (watch_op.word != '0 || bit_index != 0)) begin
        lowest_id    = ID_W'({watch_op.word, BIT_W'(bit_index)});
        lowest_found = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_file_known_r <= 1'b0;
      first_id_known_r   <= 1'b0;
      first_file_r       <= '0;
      first_id_r         <= '0;
    end else begin
      if (!first_file_known_r && any_push) begin
        first_file_known_r <= 1'b1;
        first_file_r       <= push_file;
      end
      if (watch_file_known && !first_id_known_r && watch_push && watch_op.kind == OP_SET
          && lowest_found) begin
        first_id_known_r <= 1'b1;
        first_id_r       <= lowest_id;
      end
    end
  end

  // The file is taken from the first push in the cycle of that push, so the
  // shadow state below also sees that operation.
  assign watch_file       = plus_file_given ? FILE_W'(plus_file)
                          : first_file_known_r ? first_file_r : push_file;
  assign watch_file_known = plus_file_given || first_file_known_r || any_push;
  assign watch_id         = plus_id_given ? ID_W'(plus_id) : first_id_r;
  assign watch_id_known   = plus_id_given || first_id_known_r;
`endif

  // configuration events
  // The checks stop after a double-bit injection is armed in the watched bank,
  // whose repair may rightly set or clear whole words. The line check also
  // stops once the watched file has been given a moderation count or timer,
  // or once any file has been frozen or moved for a swap.
  logic double_armed_r;
  logic moderated_r;
  logic swapped_r;
  logic mod_write;
  logic swap_seen;
  logic double_seen;

  always_comb begin
    mod_write   = 1'b0;
    swap_seen   = 1'b0;
    double_seen = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      mod_write |= mod_cfg_valid[b];
      swap_seen |= slot_write_valid[b] || freeze[b] != '0;
      double_seen |= inject_valid[b] && inject.two_bits && BANK_W'(b) == watch_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_armed_r <= 1'b0;
      moderated_r    <= 1'b0;
      swapped_r      <= 1'b0;
    end else begin
      if (double_seen) double_armed_r <= 1'b1;
      if (mod_write && cfg_req.write
          && (!watch_file_known || cfg_req.addr[2+:FILE_W] == watch_file)
          && (cfg_req.wdata[MOD_COUNT_LSB+:MOD_COUNT_W] != '0
          || cfg_req.wdata[MOD_TIMER_LSB+:MOD_TIMER_W] != '0))
        moderated_r <= 1'b1;
      if (swap_seen) swapped_r <= 1'b1;
    end
  end

  // shadow state of the watched file, in the order of its bank queue
  // The queue is the file's order because a merge of sets never passes
  // another operation of the same file.
  typedef struct packed {
    logic [WORDS-1:0][WORD_BITS-1:0] pend;
    logic [WORDS-1:0][WORD_BITS-1:0] en;
    logic [ID_W-1:0]                 threshold;
    logic                            deliver;
  } file_state_t;

  // found flag and lowest pending and enabled identity
  function automatic logic [ID_W:0] best_of(input file_state_t state);
    logic [ID_W:0] best;
    best = '0;
    for (int i = NUM_IDS - 1; i > 0; i--) begin
      if (state.pend[i/WORD_BITS][i%WORD_BITS] && state.en[i/WORD_BITS][i%WORD_BITS])
        best = {1'b1, ID_W'(i)};
    end
    return best;
  endfunction

  function automatic logic deliverable_of(input file_state_t state);
    logic [ID_W:0] best;
    best = best_of(state);
    return best[ID_W] && state.deliver
        && (state.threshold == '0 || best[ID_W-1:0] < state.threshold);
  endfunction

  function automatic logic [DATA_W-1:0] claim_result_of(input file_state_t state,
                                                        input logic [FILE_W-1:0] file);
    logic [ID_W:0] best;
    claim_result_of = '0;
    best = best_of(state);
    if (deliverable_of(state)) begin
      claim_result_of[CLAIM_FILE_LSB+:FILE_W] = file;
      claim_result_of[CLAIM_ID_LSB+:ID_W]     = best[ID_W-1:0];
    end
  endfunction

  // effect of one operation of the file
  function automatic file_state_t step(input file_state_t state, input bank_op_t op);
    logic [DATA_W-1:0] mask;
    logic [  ID_W:0] best;
    step = state;
    mask = op.word == '0 ? op.data & ~DATA_W'(1) : op.data;
    best = best_of(state);
    unique case (op.kind)
      OP_SET:        step.pend[op.word] = state.pend[op.word] | mask;
      OP_CLEAR:      step.pend[op.word] = state.pend[op.word] & ~mask;
      OP_SET_EN:     step.en[op.word] = state.en[op.word] | mask;
      OP_CLEAR_EN:   step.en[op.word] = state.en[op.word] & ~mask;
      OP_WRITE_PEND: step.pend[op.word] = mask;
      OP_WRITE_EN:   step.en[op.word] = mask;
      OP_TAKE_PEND:  step.pend[op.word] = '0;
      OP_CLAIM: begin
        if (deliverable_of(state)) step.pend[best[ID_W-1:0]/WORD_BITS][best[ID_W-1:0]%WORD_BITS] = 1'b0;
      end
      OP_REG_WRITE: begin
        if (op.reg_sel == FREG_THRESHOLD) step.threshold = op.data[ID_W-1:0];
        else step.deliver = op.data[0];
      end
      default: ;
    endcase
  endfunction

  file_state_t shadow_r;
  logic [WORDS-1:0][WORD_BITS-1:0] pend_r;
  logic [ID_W-1:0] best_id;
  logic deliverable;
  logic [DATA_W-1:0] claim_result;

  assign pend_r       = shadow_r.pend;
  assign best_id      = ID_W'(best_of(shadow_r));
  assign deliverable  = deliverable_of(shadow_r);
  assign claim_result = claim_result_of(shadow_r, watch_file);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shadow_r <= '0;
    else if (watch_file_known && watch_push) shadow_r <= step(shadow_r, watch_op);
  end

  // one watched operation with a response
  // A proof picks the operation freely, and a test ties i_free_pick high to
  // take every operation that arrives while none is watched. Its expected result is fixed at its
  // place in the queue and compared with the bank's response of its tag.
  logic pick;

  assign pick = i_free_pick;

  logic watch_replies;
  logic open_r;
  op_kind_e open_kind_r;
  logic [TAG_W-1:0] open_tag_r;
  logic [WORD_W-1:0] open_word_r;
  logic [DATA_W-1:0] open_expect_r;
  logic open_pend_bit_r;
  logic open_close;

  assign watch_replies = watch_op.kind inside {OP_READ_PEND, OP_TAKE_PEND, OP_CLAIM, OP_TOP};
  assign open_close = open_r && watch_resp_valid && watch_resp.tag == open_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (open_close) begin
      open_r <= 1'b0;
    end else if (!open_r && watch_file_known && watch_push && watch_replies && pick) begin
      open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_kind_r     <= OP_SET;
      open_tag_r      <= '0;
      open_word_r     <= '0;
      open_expect_r   <= '0;
      open_pend_bit_r <= 1'b0;
    end else if (!open_r && watch_push && watch_replies) begin
      open_kind_r     <= watch_op.kind;
      open_tag_r      <= watch_op.tag;
      open_word_r     <= watch_op.word;
      open_expect_r   <= watch_op.kind inside {OP_CLAIM, OP_TOP} ? claim_result
                       : pend_r[watch_op.word];
      open_pend_bit_r <= pend_r[watch_word][watch_bit];
    end
  end

  // copies of the watched row in the bank
  // The invariants below tie the shadow to every copy of the watched row and
  // file that the bank holds, so that the four properties are inductive. A
  // second shadow (issued_r) follows the operations of the watched file as
  // they leave the queue, the ordering point of the bank, and the queue
  // contents take it to the shadow of the queue entry.
  localparam int STORE = QUEUE_DEPTH - 1;
  localparam int POINTER_W = STORE > 1 ? $clog2(STORE) : 1;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ROWS = FILES_PER_BANK * WORDS;
  localparam int ADDR_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int ROW_GROUPS = (ROWS + 255) / 256;

  typedef struct packed {
    logic                                  head_valid;
    logic                                  head_mergeable;
    bank_op_t                              head_op;
    logic [STORE-1:0]                      store_valid;
    logic [STORE-1:0]                      store_mergeable;
    bank_op_t [STORE-1:0]                  store_op;
    logic [POINTER_W-1:0]                  read_pointer;
    logic [POINTER_W-1:0]                  write_pointer;
    logic [COUNT_W-1:0]                    count;
    logic                                  full;
    logic                                  head_pop;
    logic                                  claim_valid;
    logic [LOCAL_W-1:0]                    claim_file;
    logic                                  read_valid;
    read_stage_t                           read;
    logic [DATA_W-1:0]                     source_pend;
    logic [DATA_W-1:0]                     source_en;
    logic [DATA_W-1:0]                     pend_keep;
    logic [DATA_W-1:0]                     pend_set;
    logic [DATA_W-1:0]                     en_keep;
    logic [DATA_W-1:0]                     en_set;
    logic                                  modify_valid;
    op_info_t                              modify_op;
    logic [DATA_W-1:0]                     modify_pend;
    logic [DATA_W-1:0]                     modify_en;
    logic [DATA_W-1:0]                     new_pend;
    logic [DATA_W-1:0]                     new_en;
    logic                                  write_valid;
    logic                                  write_has_row;
    logic                                  write_rescan;
    logic                                  write_freg;
    logic [LOCAL_W-1:0]                    write_file;
    logic [WORD_W-1:0]                     write_word;
    logic [ROW_W-1:0]                      write_row;
    file_reg_e                             write_reg_sel;
    logic [ID_W-1:0]                       write_value;
    logic [DATA_W-1:0]                     write_pend;
    logic [DATA_W-1:0]                     write_en;
    logic [CHECK_W-1:0]                    write_pend_check;
    logic [CHECK_W-1:0]                    write_en_check;
    logic                                  write_needed;
    logic                                  write_nonzero;
    logic                                  write_multi;
    logic [BIT_W-1:0]                      write_best_bit;
    logic                                  resp_valid;
    bank_resp_t                            resp;
    logic [WINDOW_ROWS-1:0]                window_valid;
    logic [WINDOW_ROWS-1:0][ROW_W-1:0]     window_row;
    logic [WINDOW_ROWS-1:0][DATA_W-1:0]    window_pend;
    logic [WINDOW_ROWS-1:0][DATA_W-1:0]    window_en;
    logic [ROW_BITS-1:0]                   sram_row;
    logic [ROW_BITS-1:0]                   sram_rdata;
    logic                                  init_done;
    logic                                  sleep;
    logic                                  waking;
    logic [WORDS-1:0]                      summary;
    logic                                  cached_valid;
    logic [WORD_W-1:0]                     cached_word;
    logic [BIT_W-1:0]                      cached_bit;
    logic                                  cached_multi;
    logic                                  outstanding;
    logic                                  best_known;
    logic [ID_W-1:0]                       best;
    logic                                  need;
    logic                                  rescan_valid;
    logic                                  rescan_issue;
    rescan_req_t                           rescan;
    logic                                  awake;
    logic [ID_W-1:0]                       threshold;
    logic                                  deliver_en;
    logic                                  tag_open;
    logic [2**TAG_W-1:0]                   tags_open;
    logic                                  level;
    logic                                  marked;
    logic                                  sent;
    logic                                  line_file;
    logic                                  sent_level;
    logic                                  line_valid;
    line_event_t                           line;
    logic [SLOT_W-1:0]                     slot;
    logic                                  unmoderated;
    logic                                  limit_write;
  } bank_view_t;

  function automatic logic [ROW_W-1:0] row_of(input logic [LOCAL_W-1:0] local_file,
                                              input logic [WORD_W-1:0] word);
    return ROW_W'(local_file) * ROW_W'(WORDS) + ROW_W'(word);
  endfunction

  logic [ROW_W-1:0] watch_row;
  bank_view_t       bank_view[NUM_BANKS];
  bank_view_t       view;

  assign watch_row = row_of(watch_local, watch_word);

`ifdef FORMAL
`define BC_SLICE(b) bc_formal_bank.g_bank[b].g_on.u_slice
`define BC_CONTRACT bc_formal_bank.u_bank_contract
`else
`define BC_SLICE(b) bc_top.g_bank[b].u_slice
`define BC_CONTRACT bc_top.u_bank_contract
`endif

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_view
    if (WATCH_BANK < 0 || b == WATCH_BANK) begin : g_on
      logic [ADDR_W-1:0] address;

      assign address = ADDR_W'(watch_row);

      // queue
      assign bank_view[b].head_valid = `BC_SLICE(b).u_coalescer.head_valid_r;
      assign bank_view[b].head_mergeable = `BC_SLICE(b).u_coalescer.head_r.mergeable;
      assign bank_view[b].head_op = `BC_SLICE(b).u_coalescer.head_r.op;
      for (genvar i = 0; i < STORE; i++) begin : g_store
        assign bank_view[b].store_valid[i] = `BC_SLICE(b).u_coalescer.store_valid_r[i];
        assign bank_view[b].store_mergeable[i] = `BC_SLICE(b).u_coalescer.store_r[i].mergeable;
        assign bank_view[b].store_op[i] = `BC_SLICE(b).u_coalescer.store_r[i].op;
      end
      assign bank_view[b].read_pointer = `BC_SLICE(b).u_coalescer.read_pointer_r;
      assign bank_view[b].write_pointer = `BC_SLICE(b).u_coalescer.write_pointer_r;
      assign bank_view[b].count = `BC_SLICE(b).u_coalescer.count_r;
      assign bank_view[b].full = `BC_SLICE(b).u_coalescer.full_r;

      // issue
      assign bank_view[b].head_pop = `BC_SLICE(b).u_bitmap_bank.o_head_pop;
      assign bank_view[b].claim_valid = `BC_SLICE(b).u_bitmap_bank.o_claim_valid;
      assign bank_view[b].claim_file = `BC_SLICE(b).u_bitmap_bank.o_claim_file;

      // pipeline
      assign bank_view[b].read_valid = `BC_SLICE(b).u_bitmap_bank.rmw_stages.read_valid_r;
      assign bank_view[b].read = `BC_SLICE(b).u_bitmap_bank.rmw_stages.read_r;
      assign bank_view[b].source_pend = `BC_SLICE(b).u_bitmap_bank.rmw_stages.source_pend;
      assign bank_view[b].source_en = `BC_SLICE(b).u_bitmap_bank.rmw_stages.source_en;
      assign bank_view[b].pend_keep = `BC_SLICE(b).u_bitmap_bank.rmw_stages.pend_keep;
      assign bank_view[b].pend_set = `BC_SLICE(b).u_bitmap_bank.rmw_stages.pend_set;
      assign bank_view[b].en_keep = `BC_SLICE(b).u_bitmap_bank.rmw_stages.en_keep;
      assign bank_view[b].en_set = `BC_SLICE(b).u_bitmap_bank.rmw_stages.en_set;
      assign bank_view[b].modify_valid = `BC_SLICE(b).u_bitmap_bank.rmw_stages.modify_valid_r;
      assign bank_view[b].modify_op = `BC_SLICE(b).u_bitmap_bank.rmw_stages.modify_r.op;
      assign bank_view[b].modify_pend = `BC_SLICE(b).u_bitmap_bank.rmw_stages.modify_r.pend;
      assign bank_view[b].modify_en = `BC_SLICE(b).u_bitmap_bank.rmw_stages.modify_r.en;
      assign bank_view[b].new_pend = `BC_SLICE(b).u_bitmap_bank.rmw_stages.new_pend;
      assign bank_view[b].new_en = `BC_SLICE(b).u_bitmap_bank.rmw_stages.new_en;
      assign bank_view[b].write_valid = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_valid_r;
      assign bank_view[b].write_has_row = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.has_row;
      assign bank_view[b].write_rescan = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.rescan;
      assign bank_view[b].write_freg = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.freg;
      assign bank_view[b].write_file = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.local_file;
      assign bank_view[b].write_word = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.word;
      assign bank_view[b].write_row = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.row;
      assign bank_view[b].write_reg_sel = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.reg_sel;
      assign bank_view[b].write_value = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.value;
      assign bank_view[b].write_pend = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.pend;
      assign bank_view[b].write_en = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.en;
      assign bank_view[b].write_pend_check = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.pend_check;
      assign bank_view[b].write_en_check = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.en_check;
      assign bank_view[b].write_needed = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.write;
      assign bank_view[b].write_nonzero = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.nonzero;
      assign bank_view[b].write_multi = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.multi;
      assign bank_view[b].write_best_bit = `BC_SLICE(b).u_bitmap_bank.rmw_stages.write_r.best_bit;
      assign bank_view[b].resp_valid = `BC_SLICE(b).u_bitmap_bank.rmw_stages.resp_valid_r;
      assign bank_view[b].resp = `BC_SLICE(b).u_bitmap_bank.rmw_stages.resp_r;

      // window
      for (genvar e = 0; e < WINDOW_ROWS; e++) begin : g_entry
        assign bank_view[b].window_valid[e] = `BC_SLICE(b).u_bitmap_bank.issue_stage.window.valid_r[e];
        assign bank_view[b].window_row[e] = `BC_SLICE(b).u_bitmap_bank.issue_stage.window.row_r[e];
        assign bank_view[b].window_pend[e] = `BC_SLICE(b).u_bitmap_bank.issue_stage.window.pend_r[e];
        assign bank_view[b].window_en[e] = `BC_SLICE(b).u_bitmap_bank.issue_stage.window.en_r[e];
      end

      // sram row of the watched word, from the flop array or from the macros
      if (ROWS * ROW_BITS <= 4096) begin : g_flops
        assign bank_view[b].sram_row = `BC_SLICE(b).u_bitmap_bank.sram_port.sram.g_flops.mem[address];
      end else begin : g_macros
        logic [ROW_GROUPS-1:0][ROW_BITS-1:0] group_row;
        logic [7:0]                          macro_row;

        assign macro_row = 8'(address);
        for (genvar g = 0; g < ROW_GROUPS; g++) begin : g_group
          assign group_row[g] = {
            `BC_SLICE(b).u_bitmap_bank.sram_port.sram.g_macros.g_group[g].g_rest32.u_ram.u_model.mem[macro_row][ROW_BITS-129:0],
            `BC_SLICE(b).u_bitmap_bank.sram_port.sram.g_macros.g_group[g].g_wide[0].u_ram.u_model.mem[macro_row]
          };
        end
        assign bank_view[b].sram_row = group_row[32'(address) / 256];
      end
      assign bank_view[b].sram_rdata = `BC_SLICE(b).u_bitmap_bank.sram_port.sram.o_rdata;
      assign bank_view[b].init_done = `BC_SLICE(b).u_bitmap_bank.sram_port.init_done_r;
      assign bank_view[b].sleep = `BC_SLICE(b).u_bitmap_bank.sram_port.sleep_r;
      assign bank_view[b].waking = `BC_SLICE(b).u_bitmap_bank.sram_port.sram.sleep_r;

      // selection and delivery state of the watched file
      assign bank_view[b].summary = `BC_SLICE(b).u_select.summary_r[watch_local];
      assign bank_view[b].cached_valid = `BC_SLICE(b).u_select.cvalid_r[watch_local];
      assign bank_view[b].cached_word = `BC_SLICE(b).u_select.cw_r[watch_local];
      assign bank_view[b].cached_bit = `BC_SLICE(b).u_select.cbit_r[watch_local];
      assign bank_view[b].cached_multi = `BC_SLICE(b).u_select.cmulti_r[watch_local];
      assign bank_view[b].outstanding = `BC_SLICE(b).u_select.outstanding_r[watch_local];
      assign bank_view[b].best_known = `BC_SLICE(b).u_select.o_best_known[watch_local];
      assign bank_view[b].best = `BC_SLICE(b).u_select.o_best_id[watch_local];
      assign bank_view[b].need = `BC_SLICE(b).u_select.need_r[watch_local];
      assign bank_view[b].rescan_valid = `BC_SLICE(b).u_select.o_rescan_valid;
      assign bank_view[b].rescan = `BC_SLICE(b).u_select.o_rescan;
      assign bank_view[b].rescan_issue = `BC_SLICE(b).u_bitmap_bank.o_rescan_ready;
      assign bank_view[b].awake = `BC_SLICE(b).u_bitmap_bank.sram_port.awake_r;
      assign bank_view[b].threshold = `BC_SLICE(b).u_deliver.threshold_r[watch_local];
      assign bank_view[b].deliver_en = `BC_SLICE(b).u_deliver.deliver_en_r[watch_local];
      assign bank_view[b].tag_open = `BC_CONTRACT.open_r[b][open_tag_r];
      assign bank_view[b].tags_open = `BC_CONTRACT.open_r[b];

      // line of the watched file
      assign bank_view[b].level = `BC_SLICE(b).u_deliver.level_r[watch_local];
      assign bank_view[b].marked = `BC_SLICE(b).u_deliver.mark_r[watch_local];
      assign bank_view[b].sent = `BC_SLICE(b).u_deliver.sent_r[watch_local];
      assign bank_view[b].line_file = `BC_SLICE(b).u_deliver.line_file_r[watch_local];
      assign bank_view[b].sent_level = `BC_SLICE(b).u_deliver.sent_level_r;
      assign bank_view[b].line_valid = `BC_SLICE(b).u_deliver.line_valid_r;
      assign bank_view[b].line = `BC_SLICE(b).u_deliver.line_r;
      assign bank_view[b].slot = `BC_SLICE(b).u_deliver.slot_r[watch_local];
      assign bank_view[b].unmoderated = `BC_SLICE(b).u_deliver.u_moderation.unmoderated[watch_local];
      assign bank_view[b].limit_write = `BC_SLICE(b).u_deliver.u_moderation.cfg_write_r
          && `BC_SLICE(b).u_deliver.u_moderation.cfg_onehot_r[watch_local]
          && !`BC_SLICE(b).u_deliver.u_moderation.cfg_unmoderated;
    end else begin : g_off
      assign bank_view[b] = '0;
    end
  end

`undef BC_SLICE
`undef BC_CONTRACT

  always_comb begin
    view = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (BANK_W'(b) == watch_bank) view = bank_view[b];
    end
  end

  // issue-point shadow and claims in flight
  // A claim's row operation cannot be told from a clear in the pipeline, so
  // the claims of the watched file are followed through the three stages. The
  // stages move on the bank's gated clock, which only stops while they are
  // empty.
  file_state_t issued_r;
  logic        watch_pop;
  logic [2:0]  claim_stage_r;

  assign watch_pop = view.head_pop && view.head_op.local_file == watch_local;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r      <= '0;
      claim_stage_r <= '0;
    end else begin
      if (watch_file_known && watch_pop) issued_r <= step(issued_r, view.head_op);
      claim_stage_r <= {claim_stage_r[1:0], view.claim_valid && view.claim_file == watch_local};
    end
  end

  // cycles that the bank's rescan request has waited
  // No operation leaves the queue while a rescan waits, so the stages drain
  // behind it, and the SRAM cannot go to sleep under it.
  logic [1:0] rescan_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !view.rescan_valid || view.rescan_issue) rescan_wait_r <= '0;
    else if (rescan_wait_r != 2'd3) rescan_wait_r <= rescan_wait_r + 1'b1;
  end

  // queue entries in order, head first
  logic     [QUEUE_DEPTH-1:0] queued;
  logic     [QUEUE_DEPTH-1:0] queued_mergeable;
  bank_op_t [QUEUE_DEPTH-1:0] queued_op;
  file_state_t                prefix[QUEUE_DEPTH+1];

  always_comb begin
    queued[0]           = view.head_valid;
    queued_mergeable[0] = view.head_mergeable;
    queued_op[0]        = view.head_op;
    for (int k = 0; k < STORE; k++) begin
      queued[k+1]           = view.store_valid[(int'(view.read_pointer) + k) % STORE];
      queued_mergeable[k+1] = view.store_mergeable[(int'(view.read_pointer) + k) % STORE];
      queued_op[k+1]        = view.store_op[(int'(view.read_pointer) + k) % STORE];
    end
    prefix[0] = issued_r;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      prefix[k+1] = queued[k] && queued_op[k].local_file == watch_local
          ? step(prefix[k], queued_op[k]) : prefix[k];
    end
  end

  // queue counters and merge fences
  logic [COUNT_W-1:0] store_count;
  logic [STORE-1:0]   store_thermometer;
  logic               queue_counted;
  logic               queue_legal;
  logic               queue_fenced;

  assign store_count = view.count - COUNT_W'(view.head_valid);

  always_comb begin
    for (int k = 0; k < STORE; k++) begin
      store_thermometer[(int'(view.read_pointer) + k) % STORE] = k < int'(store_count);
    end
  end

  assign queue_counted = view.count <= COUNT_W'(QUEUE_DEPTH) && view.head_valid == (view.count != '0)
      && view.full == (view.count == COUNT_W'(QUEUE_DEPTH))
      && int'(view.read_pointer) < STORE && int'(view.write_pointer) < STORE
      && view.store_valid == store_thermometer
      && int'(view.write_pointer) == (int'(view.read_pointer) + int'(store_count)) % STORE;

  always_comb begin
    queue_legal  = 1'b1;
    queue_fenced = 1'b1;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (queued[k] && !(queued_op[k].kind <= OP_REG_READ
          && 32'(queued_op[k].local_file) < FILES_PER_BANK && 32'(queued_op[k].word) < WORDS
          && (!queued_mergeable[k] || queued_op[k].kind == OP_SET)))
        queue_legal = 1'b0;
      for (int j = k + 1; j < QUEUE_DEPTH; j++) begin
        if (queued[k] && queued[j] && queued_mergeable[k]
            && queued_op[j].local_file == queued_op[k].local_file
            && !(queued_op[j].kind == OP_SET && queued_op[j].word != queued_op[k].word))
          queue_fenced = 1'b0;
      end
    end
  end

  // copies of the watched row in the stages, youngest first
  logic              read_holds;
  logic              modify_holds;
  logic              write_holds;
  logic              read_has_file;
  logic              modify_has_file;
  logic              write_has_file;
  logic              file_busy;
  logic [DATA_W-1:0] sram_pend;
  logic [DATA_W-1:0] sram_en;
  logic [CHECK_W-1:0] sram_pend_code;
  logic [CHECK_W-1:0] sram_en_code;
  logic [CHECK_W-1:0] write_pend_code;
  logic [CHECK_W-1:0] write_en_code;
  logic [2*DATA_W-1:0] write_value;
  logic [2*DATA_W-1:0] modify_value;
  logic [2*DATA_W-1:0] read_post;
  logic [2*DATA_W-1:0] youngest;
  logic [2*DATA_W-1:0] selected;

  assign read_holds = view.read_valid && view.read.op.has_row && view.read.op.row == watch_row;
  assign modify_holds = view.modify_valid && view.modify_op.has_row
      && view.modify_op.row == watch_row;
  assign write_holds = view.write_valid && view.write_has_row && view.write_row == watch_row;
  assign read_has_file = view.read_valid && view.read.op.local_file == watch_local;
  assign modify_has_file = view.modify_valid && view.modify_op.local_file == watch_local;
  assign write_has_file = view.write_valid && view.write_file == watch_local;
  assign file_busy = read_has_file || modify_has_file || write_has_file;

  assign sram_pend = view.sram_row[DATA_W-1:0];
  assign sram_en = view.sram_row[CODE_W+:DATA_W];

  bc_ecc_enc sram_pend_encoder (
      .i_data (sram_pend),
      .o_check(sram_pend_code)
  );

  bc_ecc_enc sram_en_encoder (
      .i_data (sram_en),
      .o_check(sram_en_code)
  );

  bc_ecc_enc write_pend_encoder (
      .i_data (view.write_pend),
      .o_check(write_pend_code)
  );

  bc_ecc_enc write_en_encoder (
      .i_data (view.write_en),
      .o_check(write_en_code)
  );

  assign write_value = write_holds ? {view.write_en, view.write_pend} : {sram_en, sram_pend};
  assign modify_value = modify_holds ? {view.new_en, view.new_pend} : write_value;
  assign read_post = {(view.source_en & view.en_keep) | view.en_set,
                      (view.source_pend & view.pend_keep) | view.pend_set};
  assign youngest = read_holds ? read_post : modify_value;

  // value seen by the selection slice, which applies a claim at its issue
  assign selected = claim_stage_r[0] && read_holds ? read_post
      : claim_stage_r[1] && modify_holds ? {view.new_en, view.new_pend}
      : claim_stage_r[2] && write_holds ? write_value : {sram_en, sram_pend};

  // file registers, youngest write first
  logic [ID_W-1:0] threshold_youngest;
  logic            deliver_youngest;

  always_comb begin
    threshold_youngest = view.threshold;
    deliver_youngest   = view.deliver_en;
    if (view.write_valid && view.write_freg && view.write_file == watch_local) begin
      if (view.write_reg_sel == FREG_THRESHOLD) threshold_youngest = view.write_value;
      else deliver_youngest = view.write_value[0];
    end
    if (view.modify_valid && view.modify_op.freg && view.modify_op.local_file == watch_local) begin
      if (view.modify_op.reg_sel == FREG_THRESHOLD) threshold_youngest = view.modify_op.mask[ID_W-1:0];
      else deliver_youngest = view.modify_op.mask[0];
    end
    if (view.read_valid && view.read.op.freg && view.read.op.local_file == watch_local) begin
      if (view.read.op.reg_sel == FREG_THRESHOLD) threshold_youngest = view.read.op.mask[ID_W-1:0];
      else deliver_youngest = view.read.op.mask[0];
    end
  end

  // window entries of the watched row, and rows held twice
  logic [WINDOW_ROWS-1:0] window_stale;
  logic                   window_distinct;

  always_comb begin
    window_distinct = 1'b1;
    for (int e = 0; e < WINDOW_ROWS; e++) begin
      window_stale[e] = view.window_valid[e] && view.window_row[e] == watch_row
          && {view.window_en[e], view.window_pend[e]} != {sram_en, sram_pend};
      for (int other = e + 1; other < WINDOW_ROWS; other++) begin
        if (view.window_valid[e] && view.window_valid[other]
            && view.window_row[e] == view.window_row[other])
          window_distinct = 1'b0;
      end
    end
  end

  // rows of the stages belong to the bank
  function automatic logic op_in_bank(input op_info_t op);
    return 32'(op.local_file) < FILES_PER_BANK && !(op.has_row && op.freg)
        && (!op.rescan || (op.has_row && op.modify == MOD_NONE && op.reply == REPLY_NONE))
        && (!op.has_row || (32'(op.word) < WORDS && op.row == row_of(op.local_file, op.word)));
  endfunction

  logic stages_legal;

  assign stages_legal = (!view.read_valid || op_in_bank(view.read.op))
      && (!view.modify_valid || op_in_bank(view.modify_op))
      && (!view.write_valid || (32'(view.write_file) < FILES_PER_BANK
      && !(view.write_has_row && view.write_freg) && (!view.write_rescan || view.write_has_row)
      && (!view.write_needed || view.write_has_row)
      && (!view.write_has_row || (32'(view.write_word) < WORDS
      && view.write_row == row_of(view.write_file, view.write_word)))));

  // claims in flight are the oldest operation of their file
  logic claims_oldest;

  assign claims_oldest = (!claim_stage_r[0] || (view.read_valid && view.read.op.has_row
      && view.read.op.local_file == watch_local && view.read.op.modify == MOD_CLEAR_PEND
      && !view.read.op.rescan && view.read.op.reply == REPLY_NONE
      && !modify_has_file && !write_has_file))
      && (!claim_stage_r[1] || (view.modify_valid && view.modify_op.has_row
      && view.modify_op.local_file == watch_local && view.modify_op.modify == MOD_CLEAR_PEND
      && !view.modify_op.rescan && !write_has_file))
      && (!claim_stage_r[2] || (view.write_valid && view.write_has_row
      && view.write_file == watch_local && !view.write_rescan && !view.write_freg));

  // scan result of the write stage
  logic [DATA_W-1:0] write_bits;
  logic [BIT_W-1:0]  write_lowest;

  assign write_bits = view.write_pend & view.write_en;

  always_comb begin
    write_lowest = '0;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      if (write_bits[i]) write_lowest = BIT_W'(i);
    end
  end

  // selection state of the watched file
  logic [DATA_W-1:0] selected_bits;
  logic              selected_multi;
  logic [BIT_W-1:0]  selected_lowest;
  logic [ID_W:0]     issued_best;
  logic [WORDS-1:0]  summary_below;
  logic [2:0]        rescans;

  assign selected_bits = selected[DATA_W-1:0] & selected[2*DATA_W-1:DATA_W];

  always_comb begin
    selected_lowest = '0;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      if (selected_bits[i]) selected_lowest = BIT_W'(i);
    end
    selected_multi = (selected_bits & ~(DATA_W'(1) << selected_lowest)) != '0;
    for (int w = 0; w < WORDS; w++) summary_below[w] = WORD_W'(w) < view.cached_word;
  end

  assign issued_best = best_of(issued_r);
  assign rescans = 3'(view.rescan_valid && view.rescan.local_file == watch_local)
      + 3'(view.read_valid && view.read.op.rescan && view.read.op.local_file == watch_local)
      + 3'(view.modify_valid && view.modify_op.rescan && view.modify_op.local_file == watch_local)
      + 3'(write_has_file && view.write_rescan);

  // the watched reply in the queue, the read stage or the reply register
  logic [QUEUE_DEPTH-1:0] open_queued;
  logic                   open_in_read;
  logic                   open_in_reply;
  logic                   open_queue_right;

  always_comb begin
    open_queue_right = 1'b1;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      open_queued[k] = queued[k] && queued_op[k].tag == open_tag_r
          && queued_op[k].kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND, OP_CLAIM, OP_TOP,
          OP_REG_READ};
      if (open_queued[k] && !(queued_op[k].local_file == watch_local
          && queued_op[k].kind == open_kind_r
          && (open_kind_r inside {OP_CLAIM, OP_TOP} || queued_op[k].word == open_word_r)
          && open_expect_r == (open_kind_r inside {OP_CLAIM, OP_TOP}
          ? claim_result_of(prefix[k], watch_file) : prefix[k].pend[open_word_r])
          && open_pend_bit_r == prefix[k].pend[watch_word][watch_bit]))
        open_queue_right = 1'b0;
    end
  end

  // operations with a reply carry distinct tags that the queue rules count
  // as open
  localparam int REPLY_PLACES = QUEUE_DEPTH + 2;

  logic [REPLY_PLACES-1:0]            reply_held;
  logic [REPLY_PLACES-1:0][TAG_W-1:0] reply_tag;
  logic                               tags_right;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      reply_held[k] = queued[k] && queued_op[k].kind inside {OP_READ_PEND, OP_READ_EN,
          OP_TAKE_PEND, OP_CLAIM, OP_TOP, OP_REG_READ};
      reply_tag[k] = queued_op[k].tag;
    end
    reply_held[QUEUE_DEPTH]   = view.read_valid && view.read.op.reply != REPLY_NONE;
    reply_tag[QUEUE_DEPTH]    = view.read.op.tag;
    reply_held[QUEUE_DEPTH+1] = view.resp_valid;
    reply_tag[QUEUE_DEPTH+1]  = view.resp.tag;
    tags_right = 1'b1;
    for (int k = 0; k < REPLY_PLACES; k++) begin
      if (reply_held[k] && !view.tags_open[reply_tag[k]]) tags_right = 1'b0;
      for (int j = k + 1; j < REPLY_PLACES; j++) begin
        if (reply_held[k] && reply_held[j] && reply_tag[k] == reply_tag[j]) tags_right = 1'b0;
      end
    end
  end

  assign open_in_read = view.read_valid && view.read.op.reply != REPLY_NONE
      && view.read.op.tag == open_tag_r;
  assign open_in_reply = view.resp_valid && view.resp.tag == open_tag_r;

  // auxiliary invariants
  // Each holds while no injection has been armed in the watched bank, whose
  // error repair may rightly change a row.
  logic inject_armed_r;
  logic inject_seen;

  always_comb begin
    inject_seen = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      inject_seen |= inject_valid[b] && BANK_W'(b) == watch_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inject_armed_r <= 1'b0;
    else if (inject_seen) inject_armed_r <= 1'b1;
  end

  typedef enum int {
    COPY_QUEUE_COUNT,
    COPY_QUEUE_ENTRY,
    COPY_QUEUE_FENCE,
    COPY_QUEUE_ORDER,
    COPY_ISSUED_ID0,
    COPY_STAGE_ROWS,
    COPY_READ_SOURCE,
    COPY_MODIFY_SOURCE,
    COPY_WRITE_UNCHANGED,
    COPY_WRITE_CODE,
    COPY_WRITE_SCAN,
    COPY_SRAM_CODE,
    COPY_SRAM_READ,
    COPY_WINDOW_ROW,
    COPY_WINDOW_ONCE,
    COPY_YOUNGEST,
    COPY_FILE_REGS,
    COPY_INIT,
    COPY_SLEEP,
    COPY_CLAIM_OLDEST,
    COPY_SUMMARY,
    COPY_CACHED,
    COPY_CACHED_LOWEST,
    COPY_KNOWN,
    COPY_RESCAN,
    COPY_NEED,
    COPY_RESCAN_WAIT,
    COPY_BEST_IDLE,
    COPY_REPLY_TAGS,
    COPY_OPEN_TAG,
    COPY_OPEN_ONCE,
    COPY_OPEN_QUEUE,
    COPY_OPEN_READ,
    COPY_OPEN_REPLY,
    COPY_OPEN_EXPECT,
    COPY_LINE_LIMITS,
    COPY_LINE_SLOT,
    COPY_LINE_EVENT,
    COPY_LINE_QUEUE,
    COPY_LINE_DRAIN,
    COPY_LINE_KNOWN,
    COPY_LINE_RESCAN,
    COPY_LINE_SETTLED,
    COPY_LINE_FOLLOW,
    COPY_LINE_LEVEL,
    COPY_LINE_SENT,
    COPY_RULES
  } copy_rule_e;

  logic [COPY_RULES-1:0] copy_rule;

  assign copy_rule[COPY_QUEUE_COUNT] = queue_counted;
  assign copy_rule[COPY_QUEUE_ENTRY] = queue_legal;
  assign copy_rule[COPY_QUEUE_FENCE] = queue_fenced;
  assign copy_rule[COPY_QUEUE_ORDER] = shadow_r == prefix[QUEUE_DEPTH];
  assign copy_rule[COPY_ISSUED_ID0] = !issued_r.pend[0][0] && !issued_r.en[0][0];
  assign copy_rule[COPY_STAGE_ROWS] = stages_legal;
  assign copy_rule[COPY_READ_SOURCE] = !read_holds
      || {view.source_en, view.source_pend} == modify_value;
  assign copy_rule[COPY_MODIFY_SOURCE] = !modify_holds
      || {view.modify_en, view.modify_pend} == write_value;
  assign copy_rule[COPY_WRITE_UNCHANGED] = !write_holds || view.write_needed
      || {view.write_en, view.write_pend} == {sram_en, sram_pend};
  assign copy_rule[COPY_WRITE_CODE] = !write_holds
      || (view.write_pend_check == write_pend_code && view.write_en_check == write_en_code);
  assign copy_rule[COPY_WRITE_SCAN] = !(view.write_valid && view.write_has_row)
      || (view.write_nonzero == (write_bits != '0) && (write_bits == '0
      || (view.write_best_bit == write_lowest
      && view.write_multi == ((write_bits & ~(DATA_W'(1) << write_lowest)) != '0))));
  assign copy_rule[COPY_SRAM_CODE] = !view.init_done
      || (view.sram_row[DATA_W+:CHECK_W] == sram_pend_code
      && view.sram_row[CODE_W+DATA_W+:CHECK_W] == sram_en_code);
  assign copy_rule[COPY_SRAM_READ] = !(read_holds && view.read.read)
      || view.sram_rdata == view.sram_row;
  assign copy_rule[COPY_WINDOW_ROW] = !view.init_done || window_stale == '0;
  assign copy_rule[COPY_WINDOW_ONCE] = window_distinct;
  assign copy_rule[COPY_YOUNGEST] = !view.init_done
      || youngest == {issued_r.en[watch_word], issued_r.pend[watch_word]};
  assign copy_rule[COPY_FILE_REGS] = threshold_youngest == issued_r.threshold
      && deliver_youngest == issued_r.deliver;
  assign copy_rule[COPY_INIT] = view.init_done || (!view.sleep && !view.read_valid && !view.modify_valid
      && !view.write_valid && view.window_valid == '0 && issued_r == '0 && view.summary == '0
      && !view.cached_valid && view.best_known && view.best == '0 && !view.outstanding
      && !view.rescan_valid);
  assign copy_rule[COPY_SLEEP] = !view.waking && (!view.sleep || (!view.read_valid
      && !view.modify_valid && !view.write_valid && !view.resp_valid));
  assign copy_rule[COPY_CLAIM_OLDEST] = claims_oldest;
  assign copy_rule[COPY_SUMMARY] = !view.init_done || view.summary[watch_word] == (selected_bits != '0);
  assign copy_rule[COPY_CACHED] = !view.init_done || !view.cached_valid
      || view.cached_word != watch_word || (selected_bits != '0
      && view.cached_bit == selected_lowest && view.cached_multi == selected_multi);
  assign copy_rule[COPY_CACHED_LOWEST] = !view.cached_valid || (32'(view.cached_word) < WORDS
      && view.summary[view.cached_word] && (view.summary & summary_below) == '0);
  assign copy_rule[COPY_KNOWN] = (!view.best_known || view.summary != '0 || view.best == '0)
      && (!view.best_known || view.summary == '0 || view.cached_valid)
      && (view.best_known || (!view.cached_valid && view.summary != '0))
      && (!view.cached_valid || (view.best_known
      && view.best == {view.cached_word, view.cached_bit}));
  assign copy_rule[COPY_RESCAN] = rescans <= 3'd1 && view.outstanding == (rescans != '0)
      && (!view.rescan_valid || (32'(view.rescan.local_file) < FILES_PER_BANK
      && 32'(view.rescan.word) < WORDS));
  assign copy_rule[COPY_NEED] = view.need == (!view.best_known && !view.outstanding);
  assign copy_rule[COPY_RESCAN_WAIT] = !view.rescan_valid || ((rescan_wait_r == '0
      || (!view.sleep && !view.read_valid)) && (rescan_wait_r < 2'd2
      || (view.awake && !view.modify_valid)) && (rescan_wait_r < 2'd3 || !view.write_valid));
  assign copy_rule[COPY_BEST_IDLE] = file_busy || !view.best_known
      || view.best == issued_best[ID_W-1:0];
  assign copy_rule[COPY_REPLY_TAGS] = tags_right;
  assign copy_rule[COPY_OPEN_TAG] = !open_r || view.tag_open;
  assign copy_rule[COPY_OPEN_ONCE] = !open_r || ($countones({open_queued, open_in_read, open_in_reply}) == 1);
  assign copy_rule[COPY_OPEN_QUEUE] = !open_r || open_queue_right;
  assign copy_rule[COPY_OPEN_READ] = !(open_r && open_in_read) || (view.read.op.local_file == watch_local
      && view.read.op.reply == REPLY_PEND && view.read.op.word == open_word_r
      && view.source_pend == open_expect_r
      && (view.read.op.word != watch_word || open_pend_bit_r == view.source_pend[watch_bit]));
  assign copy_rule[COPY_OPEN_REPLY] = !(open_r && open_in_reply) || view.resp.data == open_expect_r;
  assign copy_rule[COPY_OPEN_EXPECT] = !open_r
      || (open_kind_r inside {OP_READ_PEND, OP_TAKE_PEND} && (open_word_r != watch_word
      || open_pend_bit_r == open_expect_r[watch_bit]))
      || (open_kind_r inside {OP_CLAIM, OP_TOP} && (open_expect_r == '0
      || (open_expect_r[CLAIM_FILE_LSB+:FILE_W] == watch_file
      && (open_expect_r[CLAIM_ID_LSB+:ID_W] != watch_id || open_pend_bit_r))));

  // quiet cycles of the watched bank
  logic [QUIET_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || bank_push || !bank_queue_empty) quiet_r <= '0;
    else if (quiet_r != QUIET_W'(LINE_WAIT)) quiet_r <= quiet_r + 1'b1;
  end

  // the line of the watched file through a quiet period
  // A quiet bank first drains its pipeline and rescans, then sets the level,
  // and then sends it within FILES_PER_BANK cycles and two more stages. The
  // counts are taken back from the line bound.
  localparam int SETTLE = LINE_WAIT - FILES_PER_BANK - 3;

  // With one file of one word in a bank, only a claim starts a rescan, so the
  // rescans end a fixed count of cycles after the last operation. With more
  // words or files a rescan may start another, and rescans of several files
  // wait on one request register, so the counts below hold at that size
  // only and the rules that use them are vacuous at every other size.
  localparam bit ONE_ROW = WORDS == 1 && FILES_PER_BANK == 1;

  logic line_watched;
  logic design_deliverable;
  logic level_sent;

  assign line_watched = !moderated_r && !swapped_r;

  // level that the delivery slice must take from the state of the cycle
  // before, while the file is unmoderated and keeps its slot
  logic line_followed_r;
  logic level_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_followed_r <= 1'b0;
      level_next_r    <= 1'b0;
    end else begin
      line_followed_r <= line_watched;
      level_next_r    <= view.best_known ? design_deliverable : view.level;
    end
  end
  assign design_deliverable = view.best_known && view.best != '0 && view.deliver_en
      && (view.threshold == '0 || view.best < view.threshold);
  assign level_sent = view.sent ? view.sent_level
      : view.line_file ? view.line.level : o_irq[watch_file];

  assign copy_rule[COPY_LINE_LIMITS] = moderated_r || (view.unmoderated && !view.limit_write);
  assign copy_rule[COPY_LINE_SLOT] = swapped_r || view.slot == SLOT_W'(watch_file);
  assign copy_rule[COPY_LINE_EVENT] = swapped_r || ((view.marked || level_sent == view.level)
      && (!view.line_file || (view.line_valid && view.line.slot == view.slot)));
  assign copy_rule[COPY_LINE_QUEUE] = 32'(quiet_r) <= LINE_WAIT && (quiet_r == '0 || !view.head_valid);
  assign copy_rule[COPY_LINE_DRAIN] = (quiet_r == '0 || !view.read_valid || view.read.op.rescan)
      && (32'(quiet_r) < 2 || !view.modify_valid || view.modify_op.rescan)
      && (32'(quiet_r) < 3 || !view.write_valid || view.write_rescan);
  assign copy_rule[COPY_LINE_KNOWN] = !ONE_ROW || 32'(quiet_r) < 4 || view.best_known || view.outstanding;
  assign copy_rule[COPY_LINE_RESCAN] = !ONE_ROW || 32'(quiet_r) < 3
      || ((!view.rescan_valid || 32'(quiet_r) <= 5 + 32'(rescan_wait_r))
      && (!view.read_valid || 32'(quiet_r) <= 9) && (!view.modify_valid || 32'(quiet_r) <= 10)
      && (!view.write_valid || 32'(quiet_r) <= 11));
  assign copy_rule[COPY_LINE_FOLLOW] = !line_followed_r || view.level == level_next_r;
  assign copy_rule[COPY_LINE_SETTLED] = !ONE_ROW || 32'(quiet_r) < SETTLE || (!view.read_valid
      && !view.modify_valid && !view.write_valid && !view.rescan_valid && !view.outstanding
      && view.best_known);
  assign copy_rule[COPY_LINE_LEVEL] = !ONE_ROW || !line_watched || 32'(quiet_r) <= SETTLE
      || view.level == design_deliverable;
  assign copy_rule[COPY_LINE_SENT] = !ONE_ROW || !line_watched
      || ((32'(quiet_r) <= SETTLE + FILES_PER_BANK || !view.marked)
      && (32'(quiet_r) <= SETTLE + FILES_PER_BANK + 1 || !view.sent)
      && (32'(quiet_r) <= SETTLE + FILES_PER_BANK + 2 || !view.line_file));

  // checked conditions
  logic active;
  logic resp_id_watched;
  logic nothing_lost;
  logic no_duplicate;
  logic correct_choice;
  logic line_bounded;

  assign active = i_rst_n && watch_file_known && !double_armed_r;

  // The auxiliary invariants hold until any injection is armed in the bank.
  // The proofs that assert them take no injection at all.
  logic copies_active;

`ifdef FORMAL
  assign copies_active = active;
`else
  assign copies_active = active && !inject_armed_r;
`endif
  assign resp_id_watched = watch_resp.data[CLAIM_ID_LSB+:ID_W] == watch_id;

  // a read of the watched word returns every set queued since its last clear
  assign nothing_lost = !(active && watch_id_known && open_close
      && open_kind_r inside {OP_READ_PEND, OP_TAKE_PEND} && open_word_r == watch_word
      && open_pend_bit_r && !watch_resp.data[watch_bit]);

  // a claim returns the watched identity only while it is pending, and only
  // a set makes it pending again after a claim took it
  assign no_duplicate = !(active && watch_id_known && open_close && open_kind_r == OP_CLAIM
      && resp_id_watched && watch_resp.data != '0 && !open_pend_bit_r);

  // a claim or top returns the best deliverable identity at its place
  assign correct_choice = !(active && open_close && open_kind_r inside {OP_CLAIM, OP_TOP}
      && watch_resp.data != open_expect_r);

  // the line follows the file once its bank has been quiet for the bound
  assign line_bounded = !(active && !moderated_r && !swapped_r
      && quiet_r == QUIET_W'(LINE_WAIT) && o_irq[watch_file] != deliverable);

`ifdef FORMAL
  always_comb begin
`ifdef PROOF_NOTHING_LOST
    nothing_lost_check : assert (nothing_lost);
`endif
`ifdef PROOF_NO_DUPLICATE
    no_duplicate_check : assert (no_duplicate);
`endif
`ifdef PROOF_CORRECT_CHOICE
    correct_choice_check : assert (correct_choice);
`endif
`ifdef PROOF_LINE_BOUND
    line_bound_check : assert (line_bounded);
`endif
`ifdef PROOF_COPIES
    if (copies_active) begin
      for (int rule = 0; rule < COPY_LINE_LIMITS; rule++) assert (copy_rule[rule]);
`ifdef PROOF_LINE_BOUND
      for (int rule = COPY_LINE_LIMITS; rule < COPY_RULES; rule++) assert (copy_rule[rule]);
`endif
    end
`endif
`ifdef PROOF_COVER
    push_seen : cover (active && watch_push);
    reply_seen : cover (active && open_close);
    claim_checked : cover (active && open_close && open_kind_r == OP_CLAIM && watch_resp.data != '0);
    line_checked : cover (active && !moderated_r && !swapped_r && quiet_r == QUIET_W'(LINE_BOUND)
        && deliverable);
`endif
  end
`else
  // checks start in the second cycle after reset, read through the
  // sampled flop so that every simulator leaves out the same cycle
  logic checks_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b0;
    else checks_on_r <= 1'b1;
  end

  default disable iff (!i_rst_n || !$sampled(checks_on_r));

  nothing_lost_check :
  assert property (@(posedge i_clk) nothing_lost)
  else $error("set of identity %0d of file %0d lost", watch_id, watch_file);

  no_duplicate_check :
  assert property (@(posedge i_clk) no_duplicate)
  else $error("claim returned identity %0d of file %0d twice", watch_id, watch_file);

  correct_choice_check :
  assert property (@(posedge i_clk) correct_choice)
  else $error("claim of file %0d returned %h, expected %h", watch_file, watch_resp.data,
              open_expect_r);

  // the checks above met their cases
  claim_checked :
  cover property (@(posedge i_clk) active && open_close && open_kind_r == OP_CLAIM
                  && watch_resp.data != '0);

  pending_read_checked :
  cover property (@(posedge i_clk) active && watch_id_known && open_close
                  && (open_kind_r == OP_READ_PEND || open_kind_r == OP_TAKE_PEND)
                  && open_word_r == watch_word && open_pend_bit_r);

  line_checked :
  cover property (@(posedge i_clk) active && !moderated_r && !swapped_r
                  && quiet_r == QUIET_W'(LINE_WAIT) && deliverable);

  copy_check :
  assert property (@(posedge i_clk) !copies_active || copy_rule == '1)
  else $error("auxiliary invariants %b of file %0d row %0d do not hold", ~copy_rule, watch_file,
              watch_row);

  line_bound_check :
  assert property (@(posedge i_clk) line_bounded)
  else $error("line of file %0d is %b after %0d quiet cycles", watch_file, o_irq[watch_file],
              LINE_WAIT);
`endif

endmodule

`ifndef FORMAL
bind bc_top bc_proof_checker #(
    .NUM_CORES     (NUM_CORES),
    .FILES_PER_CORE(FILES_PER_CORE),
    .NUM_IDS       (NUM_IDS),
    .NUM_BANKS     (NUM_BANKS)
) u_proof_checker (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .push_valid      (push_valid),
    .push_op         (push_op),
    .push_ready      (push_ready),
    .queue_empty     (queue_empty),
    .bank_resp_valid (bank_resp_valid),
    .bank_resp       (bank_resp),
    .mod_cfg_valid   (mod_cfg_valid),
    .cfg_req         (cfg_req),
    .inject_valid    (inject_valid),
    .inject          (inject),
    .slot_write_valid(slot_write_valid),
    .freeze          (freeze),
    .o_irq           (o_irq),
    .i_free_file     ('0),
    .i_free_id       ('0),
    .i_free_pick     (1'b1)
);
`endif
