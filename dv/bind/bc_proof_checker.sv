module bc_proof_checker
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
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
  logic [WORDS-1:0][WORD_BITS-1:0] pend_r;
  logic [WORDS-1:0][WORD_BITS-1:0] en_r;
  logic [ID_W-1:0] threshold_r;
  logic deliver_r;
  logic [WORDS-1:0][WORD_BITS-1:0] ready_bits;
  logic [ID_W-1:0] best_id;
  logic best_found;
  logic deliverable;
  logic [DATA_W-1:0] claim_result;
  logic [DATA_W-1:0] op_mask;

  always_comb begin
    for (int w = 0; w < WORDS; w++) ready_bits[w] = pend_r[w] & en_r[w];
    ready_bits[0][0] = 1'b0;
  end

  always_comb begin
    best_id    = '0;
    best_found = 1'b0;
    for (int i = NUM_IDS - 1; i > 0; i--) begin
      if (ready_bits[i/WORD_BITS][i%WORD_BITS]) begin
        best_id    = ID_W'(i);
        best_found = 1'b1;
      end
    end
  end

  assign deliverable = best_found && deliver_r && (threshold_r == '0 || best_id < threshold_r);

  always_comb begin
    claim_result = '0;
    if (deliverable) begin
      claim_result[CLAIM_FILE_LSB+:FILE_W] = watch_file;
      claim_result[CLAIM_ID_LSB+:ID_W]     = best_id;
    end
  end

  assign op_mask = watch_op.word == '0 ? watch_op.data & ~DATA_W'(1) : watch_op.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= '0;
      en_r        <= '0;
      threshold_r <= '0;
      deliver_r   <= 1'b0;
    end else if (watch_file_known && watch_push) begin
      unique case (watch_op.kind)
        OP_SET:        pend_r[watch_op.word] <= pend_r[watch_op.word] | op_mask;
        OP_CLEAR:      pend_r[watch_op.word] <= pend_r[watch_op.word] & ~op_mask;
        OP_SET_EN:     en_r[watch_op.word] <= en_r[watch_op.word] | op_mask;
        OP_CLEAR_EN:   en_r[watch_op.word] <= en_r[watch_op.word] & ~op_mask;
        OP_WRITE_PEND: pend_r[watch_op.word] <= op_mask;
        OP_WRITE_EN:   en_r[watch_op.word] <= op_mask;
        OP_TAKE_PEND:  pend_r[watch_op.word] <= '0;
        OP_CLAIM: begin
          if (deliverable) pend_r[best_id/WORD_BITS][best_id%WORD_BITS] <= 1'b0;
        end
        OP_REG_WRITE: begin
          if (watch_op.reg_sel == FREG_THRESHOLD) threshold_r <= watch_op.data[ID_W-1:0];
          else deliver_r <= watch_op.data[0];
        end
        default: ;
      endcase
    end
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
    if (!open_r && watch_push && watch_replies) begin
      open_kind_r     <= watch_op.kind;
      open_tag_r      <= watch_op.tag;
      open_word_r     <= watch_op.word;
      open_expect_r   <= watch_op.kind inside {OP_CLAIM, OP_TOP} ? claim_result
                       : pend_r[watch_op.word];
      open_pend_bit_r <= pend_r[watch_word][watch_bit];
    end
  end

  // quiet cycles of the watched bank
  logic [QUIET_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || bank_push || !bank_queue_empty) quiet_r <= '0;
    else if (quiet_r != QUIET_W'(LINE_WAIT)) quiet_r <= quiet_r + 1'b1;
  end

  // checked conditions
  logic active;
  logic resp_id_watched;
  logic nothing_lost;
  logic no_duplicate;
  logic correct_choice;
  logic line_bounded;

  assign active = i_rst_n && watch_file_known && !double_armed_r;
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
`ifdef PROOF_COVER
    push_seen : cover (active && watch_push);
    reply_seen : cover (active && open_close);
    claim_checked : cover (active && open_close && open_kind_r == OP_CLAIM && watch_resp.data != '0);
    line_checked : cover (active && !moderated_r && !swapped_r && quiet_r == QUIET_W'(LINE_BOUND)
        && deliverable);
`endif
  end
`else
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
