module bc_formal_bank
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 1,
    parameter int FILES_PER_CORE = 2,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    parameter int QUEUE_DEPTH = 2,
    parameter int WATCH_BANK = -1,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS
) (
    input logic i_clk,

    // bank queues
    input logic     [NUM_BANKS-1:0] push_valid,
    input bank_op_t [NUM_BANKS-1:0] push_op,

    // configuration side of the slices
    input logic        [   NUM_BANKS-1:0]                     inject_valid,
    input ecc_inject_t                                        inject,
    input logic        [IDLE_LIMIT_W-1:0]                     idle_limit,
    input logic        [   NUM_BANKS-1:0]                     slot_write_valid,
    input logic        [   NUM_BANKS-1:0][       LOCAL_W-1:0] slot_write_file,
    input logic        [   NUM_BANKS-1:0][        SLOT_W-1:0] slot_write_slot,
    input logic                                               mod_tick,
    input logic        [   NUM_BANKS-1:0][FILES_PER_BANK-1:0] freeze,
    input logic        [   NUM_BANKS-1:0]                     mod_cfg_valid,
    input cfg_req_t                                           cfg_req,

    // watched file and identity, held constant, and the pick of a watched reply
    input logic [FILE_W-1:0] free_file,
    input logic [  ID_W-1:0] free_id,
    input logic              free_pick
);

  // reset in the first cycle only
  logic                   started_r = 1'b0;
  logic                   rst_n;
  logic [FILE_W+ID_W-1:0] free_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    free_r    <= {free_file, free_id};
  end

  assign rst_n = started_r;

  always_comb begin
    if (started_r) assume ({free_file, free_id} == free_r);
    if (WATCH_BANK >= 0) assume (file_bank(free_file, $clog2(NUM_BANKS)) == BANK_W'(WATCH_BANK));
  end

  // The proofs with the auxiliary invariants arm no injection, because the
  // repair of an injected error may rightly change a row.
`ifdef PROOF_COPIES
  always_comb assume (inject_valid == '0);
`endif

  // Moderation only delays a line, so the proofs of the replies keep every
  // moderation setting at 0.
`ifndef PROOF_LINE_BOUND
`ifdef PROOF_COPIES
  always_comb assume (mod_cfg_valid == '0);
`endif
`endif

  // bank slices
  logic                             slice_push_valid[NUM_BANKS];
  bank_op_t                         slice_push_op   [NUM_BANKS];
  logic                             push_ready      [NUM_BANKS];
  logic                             queue_empty     [NUM_BANKS];
  logic                             bank_resp_valid [NUM_BANKS];
  bank_resp_t                       bank_resp       [NUM_BANKS];
  logic                             line_valid      [NUM_BANKS];
  line_event_t                      line            [NUM_BANKS];
  logic                             slice_inject    [NUM_BANKS];
  logic                             slice_slot_write[NUM_BANKS];
  logic                             slice_cfg_valid [NUM_BANKS];
  logic        [FILES_PER_BANK-1:0] slice_freeze    [NUM_BANKS];
  logic        [     NUM_FILES-1:0] irq;

  // A run of one bank (WATCH_BANK) builds that slice alone and watches a file
  // of it. The other banks are idle and send no line events.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    if (WATCH_BANK >= 0 && b != WATCH_BANK) begin : g_off
      assign slice_push_valid[b] = 1'b0;
      assign slice_push_op[b]    = '0;
      assign slice_inject[b]     = 1'b0;
      assign slice_slot_write[b] = 1'b0;
      assign slice_cfg_valid[b]  = 1'b0;
      assign slice_freeze[b]     = '0;
      assign push_ready[b]       = 1'b0;
      assign queue_empty[b]      = 1'b1;
      assign bank_resp_valid[b]  = 1'b0;
      assign bank_resp[b]        = '0;
      assign line_valid[b]       = 1'b0;
      assign line[b]             = '0;
    end else begin : g_on
      assign slice_push_valid[b] = push_valid[b];
      assign slice_push_op[b]    = push_op[b];
      assign slice_inject[b]     = inject_valid[b];
      assign slice_slot_write[b] = slot_write_valid[b];
      assign slice_cfg_valid[b]  = mod_cfg_valid[b];
      assign slice_freeze[b]     = freeze[b];

      bc_bank_slice #(
          .BANK          (b),
          .NUM_CORES     (NUM_CORES),
          .FILES_PER_CORE(FILES_PER_CORE),
          .NUM_IDS       (NUM_IDS),
          .NUM_BANKS     (NUM_BANKS),
          .QUEUE_DEPTH   (QUEUE_DEPTH)
      ) u_slice (
          .i_clk             (i_clk),
          .i_rst_n           (rst_n),
          .i_push_valid      (push_valid[b]),
          .i_push_op         (push_op[b]),
          .o_push_ready      (push_ready[b]),
          .o_queue_empty     (queue_empty[b]),
          .o_reg_pending     (),
          .o_resp_valid      (bank_resp_valid[b]),
          .o_resp            (bank_resp[b]),
          .o_ecc_valid       (),
          .o_ecc             (),
          .i_inject_valid    (inject_valid[b]),
          .i_inject          (inject),
          .o_inject_taken    (),
          .o_init_done       (),
          .i_idle_limit      (idle_limit),
          .o_gated           (),
          .o_sram_read       (),
          .o_sram_write      (),
          .o_bank_busy       (),
          .o_select_busy     (),
          .o_line_valid      (line_valid[b]),
          .o_line            (line[b]),
          .i_slot_write_valid(slot_write_valid[b]),
          .i_slot_write_file (slot_write_file[b]),
          .i_slot_write_slot (slot_write_slot[b]),
          .i_mod_tick        (mod_tick),
          .i_freeze          (freeze[b]),
          .o_freeze_quiet    (),
          .o_unsent          (),
          .o_timer_open      (),
          .i_cfg_valid       (mod_cfg_valid[b]),
          .i_cfg_req         (cfg_req),
          .o_cfg_done        (),
          .o_cfg_rdata       (),
          .o_cfg_error       ()
      );
    end
  end

  bc_line_router #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_BANKS     (NUM_BANKS)
  ) u_line_router (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_line_valid(line_valid),
      .i_line      (line),
      .o_irq       (irq),
      .o_core_line ()
  );

  // rules of the bank queue, assumed here and asserted in every test
  bc_bank_contract #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_bank_contract (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .push_valid     (slice_push_valid),
      .push_op        (slice_push_op),
      .push_ready     (push_ready),
      .bank_resp_valid(bank_resp_valid),
      .bank_resp      (bank_resp),
      .mod_cfg_valid  (slice_cfg_valid),
      .cfg_req        (cfg_req)
  );

  bc_proof_checker #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .WATCH_BANK    (WATCH_BANK)
  ) u_proof_checker (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .push_valid      (slice_push_valid),
      .push_op         (slice_push_op),
      .push_ready      (push_ready),
      .queue_empty     (queue_empty),
      .bank_resp_valid (bank_resp_valid),
      .bank_resp       (bank_resp),
      .mod_cfg_valid   (slice_cfg_valid),
      .cfg_req         (cfg_req),
      .inject_valid    (slice_inject),
      .inject          (inject),
      .slot_write_valid(slice_slot_write),
      .freeze          (slice_freeze),
      .o_irq           (irq),
      .i_free_file     (free_file),
      .i_free_id       (free_id),
      .i_free_pick     (free_pick)
  );

endmodule
