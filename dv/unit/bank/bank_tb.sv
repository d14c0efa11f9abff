module bank_tb #(
    parameter int BANK = 1,
    parameter int NUM_CORES = 4,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 256,
    parameter int NUM_BANKS = 2,
    localparam int FILES_PER_BANK = NUM_CORES * FILES_PER_CORE / NUM_BANKS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_head_valid,
    input  logic [                    3:0] i_head_kind,
    input  logic [    bc_pkg::LOCAL_W-1:0] i_head_local,
    input  logic [     bc_pkg::WORD_W-1:0] i_head_word,
    input  logic [     bc_pkg::DATA_W-1:0] i_head_data,
    input  logic                           i_head_reg_sel,
    input  logic [      bc_pkg::TAG_W-1:0] i_head_tag,
    input  logic [bc_pkg::SET_COUNT_W-1:0] i_head_sets,
    output logic                           o_head_pop,
    input  logic                           i_rescan_valid,
    input  logic [    bc_pkg::LOCAL_W-1:0] i_rescan_local,
    input  logic [     bc_pkg::WORD_W-1:0] i_rescan_word,
    output logic                           o_rescan_ready,
    input  logic [     FILES_PER_BANK-1:0] i_best_known,
    input  logic [       bc_pkg::ID_W-1:0] i_best_id          [FILES_PER_BANK],
    input  logic [       bc_pkg::ID_W-1:0] i_threshold        [FILES_PER_BANK],
    input  logic [     FILES_PER_BANK-1:0] i_deliver_en,
    output logic                           o_claim_valid,
    output logic [    bc_pkg::LOCAL_W-1:0] o_claim_file,
    output logic                           o_upd_valid,
    output logic [    bc_pkg::LOCAL_W-1:0] o_upd_local,
    output logic [     bc_pkg::WORD_W-1:0] o_upd_word,
    output logic                           o_upd_nonzero,
    output logic                           o_upd_multi,
    output logic [      bc_pkg::BIT_W-1:0] o_upd_best_bit,
    output logic                           o_upd_rescan,
    output logic [bc_pkg::SET_COUNT_W-1:0] o_upd_sets,
    output logic                           o_freg_valid,
    output logic [    bc_pkg::LOCAL_W-1:0] o_freg_local,
    output logic                           o_freg_reg_sel,
    output logic [       bc_pkg::ID_W-1:0] o_freg_value,
    output logic                           o_resp_valid,
    output logic [      bc_pkg::TAG_W-1:0] o_resp_tag,
    output logic [     bc_pkg::DATA_W-1:0] o_resp_data,
    output logic                           o_ecc_valid,
    output logic [      bc_pkg::ROW_W-1:0] o_ecc_row,
    output logic [                    1:0] o_ecc_pend_kind,
    output logic [                    1:0] o_ecc_en_kind,
    input  logic                           i_inject_valid,
    input  logic                           i_inject_two_bits,
    input  logic [                    7:0] i_inject_first_bit,
    input  logic [                    7:0] i_inject_second_bit,
    output logic                           o_inject_taken,
    output logic                           o_init_done,
    input  logic                           i_wake,
    input  logic [                    7:0] i_idle_limit,
    output logic                           o_gated,
    output logic                           o_sram_read,
    output logic                           o_sram_write,
    output logic                           o_busy
);

  import bc_pkg::*;

  bank_op_t        head_op;
  rescan_req_t     rescan;
  row_update_t     upd;
  file_reg_write_t freg;
  bank_resp_t      resp;
  ecc_event_t      ecc;
  ecc_inject_t     inject;
  logic            best_known[FILES_PER_BANK];
  logic            deliver_en[FILES_PER_BANK];

  assign head_op = '{
          kind: op_kind_e'(i_head_kind),
          local_file: i_head_local,
          word: i_head_word,
          data: i_head_data,
          reg_sel: file_reg_e'(i_head_reg_sel),
          tag: i_head_tag,
          sets: i_head_sets,
          from_reg: 1'b0
      };
  assign rescan = '{local_file: i_rescan_local, word: i_rescan_word};
  assign inject = '{
          two_bits: i_inject_two_bits,
          first_bit: i_inject_first_bit,
          second_bit: i_inject_second_bit
      };

  always_comb begin
    for (int f = 0; f < FILES_PER_BANK; f++) begin
      best_known[f] = i_best_known[f];
      deliver_en[f] = i_deliver_en[f];
    end
  end

  bc_bitmap_bank #(
      .BANK(BANK),
      .NUM_CORES(NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS(NUM_IDS),
      .NUM_BANKS(NUM_BANKS)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (i_head_valid),
      .i_head_op     (head_op),
      .o_head_pop    (o_head_pop),
      .i_rescan_valid(i_rescan_valid),
      .i_rescan      (rescan),
      .o_rescan_ready(o_rescan_ready),
      .i_best_known  (best_known),
      .i_best_id     (i_best_id),
      .i_threshold   (i_threshold),
      .i_deliver_en  (deliver_en),
      .o_claim_valid (o_claim_valid),
      .o_claim_file  (o_claim_file),
      .o_upd_valid   (o_upd_valid),
      .o_upd         (upd),
      .o_freg_valid  (o_freg_valid),
      .o_freg        (freg),
      .o_resp_valid  (o_resp_valid),
      .o_resp        (resp),
      .o_ecc_valid   (o_ecc_valid),
      .o_ecc         (ecc),
      .i_inject_valid(i_inject_valid),
      .i_inject      (inject),
      .o_inject_taken(o_inject_taken),
      .o_init_done   (o_init_done),
      .i_wake        (i_wake),
      .i_idle_limit  (i_idle_limit),
      .o_gated       (o_gated),
      .o_sram_read   (o_sram_read),
      .o_sram_write  (o_sram_write),
      .o_busy        (o_busy)
  );

  assign o_upd_local = upd.local_file;
  assign o_upd_word = upd.word;
  assign o_upd_nonzero = upd.nonzero;
  assign o_upd_multi = upd.multi;
  assign o_upd_best_bit = upd.best_bit;
  assign o_upd_rescan = upd.rescan;
  assign o_upd_sets = upd.sets;
  assign o_freg_local = freg.local_file;
  assign o_freg_reg_sel = freg.reg_sel;
  assign o_freg_value = freg.value;
  assign o_resp_tag = resp.tag;
  assign o_resp_data = resp.data;
  assign o_ecc_row = ecc.row;
  assign o_ecc_pend_kind = ecc.pend_kind;
  assign o_ecc_en_kind = ecc.en_kind;

endmodule
