module bc_bank_rmw
  import bc_pkg::*;
  import bc_bank_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_gclk,
    input  logic                           i_rst_n,
    input  logic                           i_enter,
    input  read_stage_t                    i_read_load,
    input  logic                           i_query_reply,
    input  logic            [   TAG_W-1:0] i_query_tag,
    input  logic            [  DATA_W-1:0] i_query_data,
    input  logic            [ROW_BITS-1:0] i_rdata,
    output flight_t                        o_read_stage,
    output flight_t                        o_modify_stage,
    output flight_t                        o_write_stage,
    output logic                           o_read_reply,
    output logic            [  DATA_W-1:0] o_write_pend,
    output logic            [  DATA_W-1:0] o_write_en,
    output logic                           o_write_needed,
    output logic            [ROW_BITS-1:0] o_write_data,
    output logic                           o_upd_valid,
    output row_update_t                    o_upd,
    output logic                           o_freg_valid,
    output file_reg_write_t                o_freg,
    output logic                           o_resp_valid,
    output bank_resp_t                     o_resp,
    output logic                           o_ecc_valid,
    output ecc_event_t                     o_ecc,
    output logic                           o_busy
);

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

  // pipeline registers
  logic                        read_valid_r;
  read_stage_t                 read_r;
  logic                        modify_valid_r;
  modify_stage_t               modify_r;
  logic                        write_valid_r;
  write_stage_t                write_r;
  logic                        resp_valid_r;
  bank_resp_t                  resp_r;

  // read stage
  logic          [ DATA_W-1:0] sram_pend;
  logic          [ DATA_W-1:0] sram_en;
  ecc_kind_e                   sram_pend_kind;
  ecc_kind_e                   sram_en_kind;
  ecc_kind_e                   sram_pend_kind_raw;
  ecc_kind_e                   sram_en_kind_raw;
  logic          [ DATA_W-1:0] repaired_pend;
  logic          [ DATA_W-1:0] repaired_en;
  logic          [ DATA_W-1:0] source_pend;
  logic          [ DATA_W-1:0] source_en;
  logic                        read_reply;

  // modify stage
  logic          [ DATA_W-1:0] new_pend;
  logic          [ DATA_W-1:0] new_en;
  logic          [CHECK_W-1:0] new_pend_check;
  logic          [CHECK_W-1:0] new_en_check;
  logic                        scan_nonzero;
  logic                        scan_multi;
  logic          [  BIT_W-1:0] scan_index;
  logic                        row_changed;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= i_enter;
  end

  // The read stage loads in every cycle and read_valid_r alone marks it. An
  // enable from the issue decision on these flops missed the clock.
  always_ff @(posedge i_gclk) begin
    read_r <= i_read_load;
  end

  // read stage: correct, repair, take the youngest copy
  bc_ecc_dec pend_decoder (
      .i_data (i_rdata[DATA_W-1:0]),
      .i_check(i_rdata[CODE_W-1:DATA_W]),
      .o_data (sram_pend),
      .o_kind (sram_pend_kind_raw)
  );

  bc_ecc_dec en_decoder (
      .i_data (i_rdata[CODE_W+DATA_W-1:CODE_W]),
      .i_check(i_rdata[ROW_BITS-1:CODE_W+DATA_W]),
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

  always_ff @(posedge i_gclk) begin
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

  always_ff @(posedge i_gclk) begin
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

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) write_valid_r <= 1'b0;
    else write_valid_r <= modify_valid_r;
  end

  always_ff @(posedge i_gclk) begin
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

  assign o_write_pend = write_r.pend;
  assign o_write_en = write_r.en;
  assign o_write_needed = write_r.write;
  assign o_write_data = {write_r.en_check, write_r.en, write_r.pend_check, write_r.pend};

  // responses
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) resp_valid_r <= 1'b0;
    else resp_valid_r <= i_query_reply || read_reply;
  end

  always_ff @(posedge i_gclk) begin
    if (read_reply) begin
      resp_r.tag  <= read_r.op.tag;
      resp_r.data <= read_r.op.reply == REPLY_EN ? source_en : source_pend;
    end else if (i_query_reply) begin
      resp_r.tag  <= i_query_tag;
      resp_r.data <= i_query_data;
    end
  end

  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;

  // rows in flight
  assign o_read_stage = '{
          valid: read_valid_r,
          has_row: read_r.op.has_row,
          set: read_r.op.sets != '0,
          corrected: sram_pend_kind == ECC_SINGLE || sram_en_kind == ECC_SINGLE,
          local_file: read_r.op.local_file,
          row: read_r.op.row
      };
  assign o_modify_stage = '{
          valid: modify_valid_r,
          has_row: modify_r.op.has_row,
          set: modify_r.op.sets != '0,
          corrected: modify_r.pend_err == ECC_SINGLE || modify_r.en_err == ECC_SINGLE,
          local_file: modify_r.op.local_file,
          row: modify_r.op.row
      };
  assign o_write_stage = '{
          valid: write_valid_r,
          has_row: write_r.has_row,
          set: write_r.sets != '0,
          corrected: write_r.pend_err == ECC_SINGLE || write_r.en_err == ECC_SINGLE,
          local_file: write_r.local_file,
          row: write_r.row
      };
  assign o_read_reply = read_reply;
  assign o_busy = read_valid_r || modify_valid_r || write_valid_r || resp_valid_r;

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

  // a row takes exactly one source
  assert property (read_valid_r && read_r.op.has_row |-> $onehot(
      {read_r.read, read_r.from_modify || read_r.from_write || read_r.from_capture}
  ));
  assert property (read_valid_r && read_r.from_modify
      |-> modify_valid_r && modify_r.op.row == read_r.op.row);
  assert property (read_valid_r && read_r.from_write
      |-> write_valid_r && write_r.row == read_r.op.row);

  // one response a cycle
  assert property (!(i_query_reply && read_reply));
`endif

endmodule
