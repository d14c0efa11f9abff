module bc_bitmap_bank #(
    parameter  int BANK           = 0,
    parameter  int NUM_CORES      = 128,
    parameter  int FILES_PER_CORE = 4,
    parameter  int NUM_IDS        = 1024,
    parameter  int NUM_BANKS      = 8,
    localparam int NUM_FILES      = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / bc_pkg::WORD_BITS,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int ROWS_PER_BANK  = FILES_PER_BANK * WORDS_PER_FILE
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
  import bc_bank_pkg::*;

  localparam int ADDR_W = ROWS_PER_BANK > 1 ? $clog2(ROWS_PER_BANK) : 1;

  logic                       gclk;
  logic                       run;
  logic                       enter;
  read_stage_t                read_load;
  logic                       query_reply;
  logic        [   TAG_W-1:0] query_tag;
  logic        [  DATA_W-1:0] query_data;
  flight_t                    read_stage;
  flight_t                    modify_stage;
  flight_t                    write_stage;
  logic                       read_reply;
  logic        [  DATA_W-1:0] write_pend;
  logic        [  DATA_W-1:0] write_en;
  logic                       write_needed;
  logic        [ROW_BITS-1:0] write_data;
  logic        [ROW_BITS-1:0] sram_rdata;
  logic                       pipe_busy;

  bc_bank_sram #(
      .ROWS_PER_BANK(ROWS_PER_BANK)
  ) sram_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_gclk        (gclk),
      .i_wake        (i_wake),
      .i_head_valid  (i_head_valid),
      .i_rescan_valid(i_rescan_valid),
      .i_pipe_busy   (pipe_busy),
      .i_idle_limit  (i_idle_limit),
      .o_run         (run),
      .o_gated       (o_gated),
      .o_busy        (o_busy),
      .o_init_done   (o_init_done),
      .i_read        (o_sram_read),
      .i_read_row    (read_load.op.row[ADDR_W-1:0]),
      .o_rdata       (sram_rdata),
      .i_write_valid (write_stage.valid),
      .i_write_needed(write_needed),
      .i_write_row   (write_stage.row[ADDR_W-1:0]),
      .i_write_data  (write_data),
      .i_inject      (i_inject),
      .i_inject_valid(i_inject_valid),
      .o_inject_taken(o_inject_taken),
      .o_sram_write  (o_sram_write)
  );

  bc_bank_issue #(
      .BANK          (BANK),
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) issue_stage (
      .i_clk         (i_clk),
      .i_gclk        (gclk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_head_valid  (i_head_valid),
      .i_head_op     (i_head_op),
      .o_head_pop    (o_head_pop),
      .i_rescan_valid(i_rescan_valid),
      .i_rescan      (i_rescan),
      .o_rescan_ready(o_rescan_ready),
      .i_best_known  (i_best_known),
      .i_best_id     (i_best_id),
      .i_threshold   (i_threshold),
      .i_deliver_en  (i_deliver_en),
      .o_claim_valid (o_claim_valid),
      .o_claim_file  (o_claim_file),
      .i_read_stage  (read_stage),
      .i_modify_stage(modify_stage),
      .i_write_stage (write_stage),
      .i_read_reply  (read_reply),
      .i_write_pend  (write_pend),
      .i_write_en    (write_en),
      .i_sram_write  (o_sram_write),
      .o_sram_read   (o_sram_read),
      .o_enter       (enter),
      .o_read_load   (read_load),
      .o_query_reply (query_reply),
      .o_query_tag   (query_tag),
      .o_query_data  (query_data)
  );

  bc_bank_rmw rmw_stages (
      .i_clk         (i_clk),
      .i_gclk        (gclk),
      .i_rst_n       (i_rst_n),
      .i_enter       (enter),
      .i_read_load   (read_load),
      .i_query_reply (query_reply),
      .i_query_tag   (query_tag),
      .i_query_data  (query_data),
      .i_rdata       (sram_rdata),
      .o_read_stage  (read_stage),
      .o_modify_stage(modify_stage),
      .o_write_stage (write_stage),
      .o_read_reply  (read_reply),
      .o_write_pend  (write_pend),
      .o_write_en    (write_en),
      .o_write_needed(write_needed),
      .o_write_data  (write_data),
      .o_upd_valid   (o_upd_valid),
      .o_upd         (o_upd),
      .o_freg_valid  (o_freg_valid),
      .o_freg        (o_freg),
      .o_resp_valid  (o_resp_valid),
      .o_resp        (o_resp),
      .o_ecc_valid   (o_ecc_valid),
      .o_ecc         (o_ecc),
      .o_busy        (pipe_busy)
  );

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

  // nothing issues before initialization or while the sram sleeps
  assert property (o_head_pop || o_rescan_ready |-> o_init_done && !o_gated);
`endif

endmodule
