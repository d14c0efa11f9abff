module bc_bank_slice
  import bc_pkg::*;
#(
    parameter int BANK = 0,
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int QUEUE_DEPTH = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    // bank queue
    input  logic     i_push_valid,
    input  bank_op_t i_push_op,
    output logic     o_push_ready,
    output logic     o_queue_empty,
    output logic     o_reg_pending,

    // replies and errors
    output logic        o_resp_valid,
    output bank_resp_t  o_resp,
    output logic        o_ecc_valid,
    output ecc_event_t  o_ecc,
    input  logic        i_inject_valid,
    input  ecc_inject_t i_inject,
    output logic        o_inject_taken,

    // power and status
    output logic                    o_init_done,
    input  logic [IDLE_LIMIT_W-1:0] i_idle_limit,
    output logic                    o_gated,
    output logic                    o_sram_read,
    output logic                    o_sram_write,
    output logic                    o_bank_busy,
    output logic                    o_select_busy,

    // lines
    output logic                             o_line_valid,
    output line_event_t                      o_line,
    input  logic                             i_slot_write_valid,
    input  logic        [       LOCAL_W-1:0] i_slot_write_file,
    input  logic        [        SLOT_W-1:0] i_slot_write_slot,
    input  logic                             i_mod_tick,
    input  logic        [FILES_PER_BANK-1:0] i_freeze,
    output logic                             o_freeze_quiet,
    output logic                             o_unsent,
    output logic                             o_timer_open,

    // configuration
    input  logic                      i_cfg_valid,
    input  cfg_req_t                  i_cfg_req,
    output logic                      o_cfg_done,
    output logic     [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                      o_cfg_error
);

  logic                          head_valid;
  bank_op_t                      head_op;
  logic                          head_pop;
  logic                          rescan_valid;
  rescan_req_t                   rescan;
  logic                          rescan_ready;
  logic                          best_known   [FILES_PER_BANK];
  logic            [   ID_W-1:0] best_id      [FILES_PER_BANK];
  logic            [   ID_W-1:0] threshold    [FILES_PER_BANK];
  logic                          deliver_en   [FILES_PER_BANK];
  logic                          claim_valid;
  logic            [LOCAL_W-1:0] claim_file;
  logic                          upd_valid;
  row_update_t                   upd;
  logic                          freg_valid;
  file_reg_write_t               freg;
  logic                          wake;

  bc_coalescer #(
      .DEPTH(QUEUE_DEPTH)
  ) u_coalescer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_push_valid),
      .i_push_op    (i_push_op),
      .o_push_ready (o_push_ready),
      .o_head_valid (head_valid),
      .o_head_op    (head_op),
      .i_head_pop   (head_pop),
      .o_empty      (o_queue_empty),
      .o_reg_pending(o_reg_pending)
  );

  assign wake = i_push_valid || !o_queue_empty || rescan_valid;

  bc_bitmap_bank #(
      .BANK          (BANK),
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_bitmap_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (head_valid),
      .i_head_op     (head_op),
      .o_head_pop    (head_pop),
      .i_rescan_valid(rescan_valid),
      .i_rescan      (rescan),
      .o_rescan_ready(rescan_ready),
      .i_best_known  (best_known),
      .i_best_id     (best_id),
      .i_threshold   (threshold),
      .i_deliver_en  (deliver_en),
      .o_claim_valid (claim_valid),
      .o_claim_file  (claim_file),
      .o_upd_valid   (upd_valid),
      .o_upd         (upd),
      .o_freg_valid  (freg_valid),
      .o_freg        (freg),
      .o_resp_valid  (o_resp_valid),
      .o_resp        (o_resp),
      .o_ecc_valid   (o_ecc_valid),
      .o_ecc         (o_ecc),
      .i_inject_valid(i_inject_valid),
      .i_inject      (i_inject),
      .o_inject_taken(o_inject_taken),
      .o_init_done   (o_init_done),
      .i_wake        (wake),
      .i_idle_limit  (i_idle_limit),
      .o_gated       (o_gated),
      .o_sram_read   (o_sram_read),
      .o_sram_write  (o_sram_write),
      .o_busy        (o_bank_busy)
  );

  bc_select #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_select (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_upd_valid   (upd_valid),
      .i_upd         (upd),
      .i_claim_valid (claim_valid),
      .i_claim_file  (claim_file),
      .o_rescan_valid(rescan_valid),
      .o_rescan      (rescan),
      .i_rescan_ready(rescan_ready),
      .o_best_known  (best_known),
      .o_best_id     (best_id),
      .o_busy        (o_select_busy)
  );

  bc_deliver #(
      .BANK          (BANK),
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_deliver (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_best_known      (best_known),
      .i_best_id         (best_id),
      .i_freg_valid      (freg_valid),
      .i_freg            (freg),
      .o_threshold       (threshold),
      .o_deliver_en      (deliver_en),
      .o_line_valid      (o_line_valid),
      .o_line            (o_line),
      .i_slot_write_valid(i_slot_write_valid),
      .i_slot_write_file (i_slot_write_file),
      .i_slot_write_slot (i_slot_write_slot),
      .i_upd_valid       (upd_valid),
      .i_upd             (upd),
      .i_mod_tick        (i_mod_tick),
      .i_cfg_valid       (i_cfg_valid),
      .i_cfg_req         (i_cfg_req),
      .o_cfg_done        (o_cfg_done),
      .o_cfg_rdata       (o_cfg_rdata),
      .o_cfg_error       (o_cfg_error),
      .i_freeze          (i_freeze),
      .o_freeze_quiet    (o_freeze_quiet),
      .o_unsent          (o_unsent),
      .o_timer_open      (o_timer_open)
  );

endmodule
