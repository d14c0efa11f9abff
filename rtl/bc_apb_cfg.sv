module bc_apb_cfg
  import bc_pkg::*;
#(
    parameter int NUM_BANKS = bc_pkg::NUM_BANKS,
    parameter int NUM_FILES = bc_pkg::NUM_FILES,
    parameter int NUM_WIRED = bc_pkg::NUM_WIRED,
    parameter int NUM_CORE_SETS = bc_pkg::NUM_CORE_SETS,
    parameter int COUNT_W = APB_DATA_W
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic        [  APB_ADDR_W-1:0] i_paddr,
    input  logic        [  APB_DATA_W-1:0] i_pwdata,
    input  logic        [             3:0] i_pstrb,
    input  logic        [             2:0] i_pprot,
    output logic        [  APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    input  logic                           i_ecc_valid   [NUM_BANKS],
    input  ecc_event_t                     i_ecc         [NUM_BANKS],
    output logic                           o_inject_valid[NUM_BANKS],
    output ecc_inject_t                    o_inject,
    input  logic                           i_inject_taken[NUM_BANKS],
    input  logic                           i_init_done,
    input  logic                           i_db_drop,
    input  logic                           i_db_error,
    input  logic                           i_reg_error,
    input  logic                           i_sram_read   [NUM_BANKS],
    input  logic                           i_sram_write  [NUM_BANKS],
    input  logic                           i_bank_gated  [NUM_BANKS],
    output logic        [IDLE_LIMIT_W-1:0] o_idle_limit,
    output logic                           o_err_irq,
    input  logic                           i_wired_drop,
    input  logic                           i_swap_busy,
    input  logic                           i_hold,
    output logic                           o_mod_tick,

    // remote doorbell port
    input  logic                         i_remote_drop,
    input  logic                         i_remote_error,
    input  logic                         i_remote_busy,
    input  logic [        NUM_FILES-1:0] i_remote_en,
    output logic                         o_remote_en_write,
    output logic [REMOTE_EN_INDEX_W-1:0] o_remote_en_index,
    output logic [       APB_DATA_W-1:0] o_remote_en_wdata,

    // rate limiting
    output logic                            o_rate_tick,
    input  logic                            i_db_throttle,
    input  logic                            i_remote_throttle,
    input  logic         [NUM_LIMITERS-1:0] i_db_throttled,
    input  logic         [NUM_LIMITERS-1:0] i_remote_throttled,
    output limit_write_t                    o_db_limit_write,
    output limit_write_t                    o_remote_limit_write,
    output logic         [   LIMITER_W-1:0] o_limit_read_index,
    input  limit_read_t                     i_db_limit_read,
    input  limit_read_t                     i_remote_limit_read,

    // unit windows
    output cfg_req_t                  o_cfg_req,
    output logic                      o_mod_cfg_valid  [NUM_BANKS],
    input  logic                      i_mod_cfg_done   [NUM_BANKS],
    input  logic     [APB_DATA_W-1:0] i_mod_cfg_rdata  [NUM_BANKS],
    input  logic                      i_mod_cfg_error  [NUM_BANKS],
    output logic                      o_remap_cfg_valid,
    input  logic                      i_remap_cfg_done,
    input  logic     [APB_DATA_W-1:0] i_remap_cfg_rdata,
    input  logic                      i_remap_cfg_error,
    output logic                      o_steer_cfg_valid,
    input  logic                      i_steer_cfg_done,
    input  logic     [APB_DATA_W-1:0] i_steer_cfg_rdata,
    input  logic                      i_steer_cfg_error,
    output logic                      o_gate_cfg_valid,
    input  logic                      i_gate_cfg_done,
    input  logic     [APB_DATA_W-1:0] i_gate_cfg_rdata,
    input  logic                      i_gate_cfg_error
);

  localparam int EVENT_W = $clog2(2 * NUM_BANKS + 1);
  localparam int ACCESS_W = $clog2(NUM_BANKS + 1);
  localparam logic [IDLE_LIMIT_W-1:0] IDLE_RESET = IDLE_LIMIT_W'(32);
  localparam int BANK_BITS = $clog2(NUM_BANKS);

  // error location fields
  localparam int LOC_BANK_LSB = 10;
  localparam int LOC_WORD_BIT = 13;
  localparam int LOC_KIND_BIT = 14;
  localparam int LOC_VALID_BIT = 31;

  // inject fields
  localparam int INJ_SECOND_LSB = 8;
  localparam int INJ_BANK_LSB = 16;
  localparam int INJ_TWO_BIT = 24;
  localparam int INJ_ARMED_BIT = 31;

  localparam int STATUS_CE = 0;
  localparam int STATUS_UE = 1;

  // remote enable words
  localparam int REMOTE_EN_LSB = $clog2(APB_DATA_W / 8);
  localparam int REMOTE_EN_MSB = REMOTE_EN_LSB + REMOTE_EN_INDEX_W;

  // limiter windows, each a table of one word per limiter and two port registers
  localparam int LIMIT_INDEX_LSB = $clog2(APB_DATA_W / 8);
  localparam int LIMIT_TABLE_LSB = LIMIT_INDEX_LSB + LIMITER_W;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic two_bits;
    logic [INJECT_BIT_W-1:0] first_bit;
    logic [INJECT_BIT_W-1:0] second_bit;
  } inject_reg_t;

  logic ready_r;
  logic access;
  logic write;
  logic mapped;
  logic [APB_DATA_W-1:0] read_data;

  logic wr_err_ctrl;
  logic wr_err_status;
  logic wr_ce_count;
  logic wr_ue_count;
  logic wr_inject;
  logic wr_drop_count;
  logic wr_db_err_count;
  logic wr_reg_err_count;
  logic wr_bank_idle;
  logic wr_sram_reads;
  logic wr_sram_writes;
  logic wr_remote_drop_count;
  logic wr_remote_err_count;
  logic is_remote_en;
  logic wr_rate_prescale;
  logic wr_db_throttle_count;
  logic wr_remote_throttle_count;

  logic ue_irq_en_r;
  logic [ERR_STATUS_W-1:0] err_status_r;
  logic [ERR_STATUS_W-1:0] err_status_kept;
  logic [APB_DATA_W-1:0] err_loc_r;
  logic [COUNT_W-1:0] ce_count_r;
  logic [COUNT_W-1:0] ue_count_r;
  logic inject_armed_r;
  inject_reg_t inject_r;
  logic [COUNT_W-1:0] drop_count_r;
  logic [COUNT_W-1:0] db_err_count_r;
  logic [COUNT_W-1:0] reg_err_count_r;
  logic [IDLE_LIMIT_W-1:0] bank_idle_r;
  logic wr_wired_drop_count;
  logic wr_prescale;
  logic [COUNT_W-1:0] wired_drop_count_r;
  logic wired_drop_r;
  logic [PRESCALE_W-1:0] prescale_r;
  logic [PRESCALE_W-1:0] prescale_count_r;
  logic [PRESCALE_W-1:0] period_r;
  logic mod_tick_r;
  logic [COUNT_W-1:0] sram_reads_r;
  logic [COUNT_W-1:0] sram_writes_r;
  logic [COUNT_W-1:0] remote_drop_count_r;
  logic [COUNT_W-1:0] remote_err_count_r;
  logic [REMOTE_EN_REGS*APB_DATA_W-1:0] remote_en_words;
  logic throttle_irq_en_r;
  logic [PRESCALE_W-1:0] rate_prescale_r;
  logic [PRESCALE_W-1:0] rate_count_r;
  logic rate_tick_r;
  logic [PRESCALE_W-1:0] rate_prescale_nxt;
  logic [PRESCALE_W-1:0] rate_count_nxt;
  logic [COUNT_W-1:0] db_throttle_count_r;
  logic [COUNT_W-1:0] remote_throttle_count_r;

  logic ecc_any_r;
  logic [APB_DATA_W-1:0] ecc_loc_r;
  logic [EVENT_W-1:0] ce_events_r;
  logic [EVENT_W-1:0] ue_events_r;
  logic [ACCESS_W-1:0] reads_r;
  logic [ACCESS_W-1:0] writes_r;
  logic db_drop_r;
  logic db_error_r;
  logic reg_error_r;
  logic remote_drop_r;
  logic remote_error_r;
  logic db_throttle_r;
  logic remote_throttle_r;

  logic ecc_any;
  logic [APB_DATA_W-1:0] ecc_loc;
  logic [EVENT_W-1:0] ce_events;
  logic [EVENT_W-1:0] ue_events;
  logic [ACCESS_W-1:0] reads;
  logic [ACCESS_W-1:0] writes;
  logic [NUM_BANKS-1:0] gated;
  logic inject_taken;

  // the port has no wait states but holds pready low in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  // unit windows
  // An access to a unit window is passed on once and completes when the unit
  // answers, one cycle after its done, so the port has wait states there.
  logic window;
  logic window_ok;
  logic window_start;
  logic window_wait_r;
  logic window_done_r;
  logic [APB_DATA_W-1:0] window_rdata_r;
  logic window_error_r;
  logic any_done;
  logic [APB_DATA_W-1:0] any_rdata;
  logic any_error;
  logic [APB_ADDR_W-1:0] index;
  logic is_mod;
  logic is_slot_file;
  logic is_swap;
  logic is_core_set;
  logic is_route;

  assign index = APB_ADDR_W'(i_paddr[CFG_WINDOW_W-1:2]);
  assign is_mod = i_paddr[APB_ADDR_W-1:CFG_WINDOW_W] == CFG_MOD_BASE[APB_ADDR_W-1:CFG_WINDOW_W];
  assign is_slot_file = i_paddr[APB_ADDR_W-1:CFG_WINDOW_W-1]
      == CFG_SLOT_FILE_BASE[APB_ADDR_W-1:CFG_WINDOW_W-1];
  assign is_swap = i_paddr == CFG_SWAP;
  assign is_core_set = i_paddr[APB_ADDR_W-1:CFG_WINDOW_W]
      == CFG_CORE_SET_BASE[APB_ADDR_W-1:CFG_WINDOW_W];
  assign is_route = i_paddr[APB_ADDR_W-1:CFG_WINDOW_W] == CFG_ROUTE_BASE[APB_ADDR_W-1:CFG_WINDOW_W];

  assign window = is_mod || is_slot_file || is_swap || is_core_set || is_route;
  assign window_ok = i_paddr[1:0] == 2'b00 && (
      (is_mod && 32'(index) < NUM_FILES)
      || (is_slot_file && 32'(index) < NUM_FILES)
      || is_swap
      || (is_core_set && 32'(index) < NUM_CORE_SETS * CORE_SET_WORDS)
      || (is_route && 32'(index) < NUM_WIRED));
  assign window_start = i_psel && i_penable && ready_r && !i_hold && window && window_ok
      && !window_wait_r && !window_done_r;

  always_comb begin
    any_done  = i_remap_cfg_done || i_steer_cfg_done || i_gate_cfg_done;
    any_rdata = i_remap_cfg_rdata | i_steer_cfg_rdata | i_gate_cfg_rdata;
    any_error = i_remap_cfg_error || i_steer_cfg_error || i_gate_cfg_error;
    for (int b = 0; b < NUM_BANKS; b++) begin
      any_done |= i_mod_cfg_done[b];
      any_rdata |= i_mod_cfg_rdata[b];
      any_error |= i_mod_cfg_error[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_wait_r  <= 1'b0;
      window_done_r  <= 1'b0;
      window_rdata_r <= '0;
      window_error_r <= 1'b0;
    end else begin
      if (window_start) window_wait_r <= 1'b1;
      else if (any_done) window_wait_r <= 1'b0;
      if (window_wait_r && any_done) window_done_r <= 1'b1;
      else if (!i_hold) window_done_r <= 1'b0;
      if (window_wait_r && any_done) begin
        window_rdata_r <= any_rdata;
        window_error_r <= any_error;
      end
    end
  end

  assign o_cfg_req.write = i_pwrite;
  assign o_cfg_req.addr = i_paddr;
  assign o_cfg_req.wdata = i_pwdata;
  assign o_remap_cfg_valid = window_start && (is_slot_file || is_swap);
  assign o_steer_cfg_valid = window_start && is_core_set;
  assign o_gate_cfg_valid = window_start && is_route;
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_mod_cfg_valid[b] = window_start && is_mod &&
          file_bank(FILE_W'(index), BANK_BITS) == BANK_W'(b);
    end
  end

  // Registers of this block answer in the access phase. Window accesses with a
  // bad index do the same, with an error.
  logic local_ready;
  assign local_ready = ready_r && !i_hold && (!window || !window_ok);
  assign access = i_psel && i_penable && local_ready;
  assign write = access && i_pwrite && !window;

  // write decode
  assign wr_err_ctrl = write && i_paddr == CFG_ERR_CTRL;
  assign wr_err_status = write && i_paddr == CFG_ERR_STATUS;
  assign wr_ce_count = write && i_paddr == CFG_ERR_CE_COUNT;
  assign wr_ue_count = write && i_paddr == CFG_ERR_UE_COUNT;
  assign wr_inject = write && i_paddr == CFG_INJECT;
  assign wr_drop_count = write && i_paddr == CFG_DB_DROP_COUNT;
  assign wr_db_err_count = write && i_paddr == CFG_DB_ERR_COUNT;
  assign wr_reg_err_count = write && i_paddr == CFG_REG_ERR_COUNT;
  assign wr_bank_idle = write && i_paddr == CFG_BANK_IDLE;
  assign wr_sram_reads = write && i_paddr == CFG_SRAM_READS;
  assign wr_sram_writes = write && i_paddr == CFG_SRAM_WRITES;
  assign wr_wired_drop_count = write && i_paddr == CFG_WIRED_DROP_COUNT;
  assign wr_prescale = write && i_paddr == CFG_MOD_PRESCALE;
  assign wr_remote_drop_count = write && i_paddr == CFG_REMOTE_DROP_COUNT;
  assign wr_remote_err_count = write && i_paddr == CFG_REMOTE_ERR_COUNT;
  assign wr_rate_prescale = write && i_paddr == CFG_RATE_PRESCALE;

  // remote enables, held beside the remote doorbell port
  assign is_remote_en = i_paddr[APB_ADDR_W-1:REMOTE_EN_MSB]
      == CFG_REMOTE_EN_BASE[APB_ADDR_W-1:REMOTE_EN_MSB] && i_paddr[REMOTE_EN_LSB-1:0] == '0;
  assign o_remote_en_write = write && is_remote_en;
  assign o_remote_en_index = i_paddr[REMOTE_EN_LSB+:REMOTE_EN_INDEX_W];
  assign o_remote_en_wdata = i_pwdata;
  assign remote_en_words = (REMOTE_EN_REGS * APB_DATA_W)'(i_remote_en);

  // limiter windows, held in the rate limiter of each doorbell port
  logic is_db_limit;
  logic is_remote_limit;
  logic [LIMIT_WINDOW_W-1:0] limit_offset;
  logic [LIMIT_WINDOW_W-LIMIT_TABLE_LSB-1:0] limit_table;
  logic limit_window;
  logic limit_aligned;
  logic limit_match;
  logic limit_cfg;
  logic limit_tokens;
  logic limit_throttled;
  logic limit_count;
  limit_write_t limit_write;
  limit_read_t limit_read;
  logic limit_mapped;
  logic [APB_DATA_W-1:0] limit_data;

  assign is_db_limit = i_paddr[APB_ADDR_W-1:LIMIT_WINDOW_W]
      == CFG_DB_LIMIT_BASE[APB_ADDR_W-1:LIMIT_WINDOW_W];
  assign is_remote_limit = i_paddr[APB_ADDR_W-1:LIMIT_WINDOW_W]
      == CFG_RD_LIMIT_BASE[APB_ADDR_W-1:LIMIT_WINDOW_W];
  assign limit_window = is_db_limit || is_remote_limit;
  assign limit_offset = i_paddr[LIMIT_WINDOW_W-1:0];
  assign limit_table = limit_offset[LIMIT_WINDOW_W-1:LIMIT_TABLE_LSB];
  assign limit_aligned = limit_offset[LIMIT_INDEX_LSB-1:0] == '0;

  // register decodes, qualified by the window so that other addresses read 0
  assign limit_match = limit_window && limit_aligned
      && limit_table == LIMIT_MATCH_OFFSET[LIMIT_WINDOW_W-1:LIMIT_TABLE_LSB];
  assign limit_cfg = limit_window && limit_aligned
      && limit_table == LIMIT_CFG_OFFSET[LIMIT_WINDOW_W-1:LIMIT_TABLE_LSB];
  assign limit_tokens = limit_window && limit_aligned
      && limit_table == LIMIT_TOKENS_OFFSET[LIMIT_WINDOW_W-1:LIMIT_TABLE_LSB];
  assign limit_throttled = limit_window && limit_offset == LIMIT_THROTTLED_OFFSET;
  assign limit_count = limit_window && limit_offset == LIMIT_THROTTLE_COUNT_OFFSET;
  assign o_limit_read_index = limit_offset[LIMIT_INDEX_LSB+:LIMITER_W];

  always_comb begin
    limit_write = '0;
    limit_write.index = limit_offset[LIMIT_INDEX_LSB+:LIMITER_W];
    limit_write.value = i_pwdata[LIMIT_VALUE_LSB+:DEVICE_ID_W];
    limit_write.mask = i_pwdata[LIMIT_MASK_LSB+:DEVICE_ID_W];
    limit_write.enable = i_pwdata[LIMIT_ENABLE_BIT];
    limit_write.rate = i_pwdata[LIMIT_RATE_LSB+:RATE_W];
    limit_write.burst = i_pwdata[LIMIT_BURST_LSB+:BURST_W];

    o_db_limit_write = limit_write;
    o_db_limit_write.match_write = write && is_db_limit && limit_match;
    o_db_limit_write.cfg_write = write && is_db_limit && limit_cfg;
    o_db_limit_write.throttled_write = write && is_db_limit && limit_throttled;
    if (o_db_limit_write.throttled_write) o_db_limit_write.clear = i_pwdata[NUM_LIMITERS-1:0];

    o_remote_limit_write = limit_write;
    o_remote_limit_write.match_write = write && is_remote_limit && limit_match;
    o_remote_limit_write.cfg_write = write && is_remote_limit && limit_cfg;
    o_remote_limit_write.throttled_write = write && is_remote_limit && limit_throttled;
    if (o_remote_limit_write.throttled_write)
      o_remote_limit_write.clear = i_pwdata[NUM_LIMITERS-1:0];
  end

  assign wr_db_throttle_count = write && is_db_limit && limit_count;
  assign wr_remote_throttle_count = write && is_remote_limit && limit_count;

  always_comb begin
    limit_read   = is_remote_limit ? i_remote_limit_read : i_db_limit_read;
    limit_mapped = is_db_limit || is_remote_limit;
    limit_data   = '0;
    if (limit_match) begin
      limit_data[LIMIT_VALUE_LSB+:DEVICE_ID_W] = limit_read.value;
      limit_data[LIMIT_MASK_LSB+:DEVICE_ID_W]  = limit_read.mask;
    end else if (limit_cfg) begin
      limit_data[LIMIT_ENABLE_BIT] = limit_read.enable;
      limit_data[LIMIT_RATE_LSB+:RATE_W] = limit_read.rate;
      limit_data[LIMIT_BURST_LSB+:BURST_W] = limit_read.burst;
    end else if (limit_tokens) begin
      limit_data[BURST_W-1:0] = limit_read.tokens;
    end else if (limit_throttled) begin
      limit_data = APB_DATA_W'(is_remote_limit ? i_remote_throttled : i_db_throttled);
    end else if (limit_count) begin
      limit_data = APB_DATA_W'(is_remote_limit ? remote_throttle_count_r : db_throttle_count_r);
    end else begin
      limit_mapped = 1'b0;
    end
  end

  // event collection
  always_comb begin
    ecc_any = 1'b0;
    ecc_loc = '0;
    ce_events = '0;
    ue_events = '0;
    reads = '0;
    writes = '0;
    inject_taken = 1'b0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (i_ecc_valid[b]) begin
        ce_events += EVENT_W'(i_ecc[b].pend_kind == ECC_SINGLE);
        ce_events += EVENT_W'(i_ecc[b].en_kind == ECC_SINGLE);
        ue_events += EVENT_W'(i_ecc[b].pend_kind == ECC_DOUBLE);
        ue_events += EVENT_W'(i_ecc[b].en_kind == ECC_DOUBLE);
        if (i_ecc[b].pend_kind != ECC_NONE || i_ecc[b].en_kind != ECC_NONE) begin
          ecc_any = 1'b1;
          ecc_loc = '0;
          ecc_loc[ROW_W-1:0] = i_ecc[b].row;
          ecc_loc[LOC_BANK_LSB+:BANK_W] = BANK_W'(b);
          ecc_loc[LOC_VALID_BIT] = 1'b1;
          if (i_ecc[b].pend_kind != ECC_NONE) begin
            ecc_loc[LOC_KIND_BIT] = i_ecc[b].pend_kind == ECC_DOUBLE;
          end else begin
            ecc_loc[LOC_WORD_BIT] = 1'b1;
            ecc_loc[LOC_KIND_BIT] = i_ecc[b].en_kind == ECC_DOUBLE;
          end
        end
      end
      reads += ACCESS_W'(i_sram_read[b]);
      writes += ACCESS_W'(i_sram_write[b]);
      gated[b] = i_bank_gated[b];
      if (i_inject_taken[b] && int'(inject_r.bank) == b) inject_taken = 1'b1;
    end
  end

  // events are registered once before they reach the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_any_r <= 1'b0;
      ecc_loc_r <= '0;
      ce_events_r <= '0;
      ue_events_r <= '0;
      reads_r <= '0;
      writes_r <= '0;
      db_drop_r <= 1'b0;
      db_error_r <= 1'b0;
      reg_error_r <= 1'b0;
      remote_drop_r <= 1'b0;
      remote_error_r <= 1'b0;
      db_throttle_r <= 1'b0;
      remote_throttle_r <= 1'b0;
      wired_drop_r <= 1'b0;
    end else begin
      ecc_any_r <= ecc_any;
      ecc_loc_r <= ecc_loc;
      ce_events_r <= ce_events;
      ue_events_r <= ue_events;
      reads_r <= reads;
      writes_r <= writes;
      db_drop_r <= i_db_drop;
      db_error_r <= i_db_error;
      reg_error_r <= i_reg_error;
      remote_drop_r <= i_remote_drop;
      remote_error_r <= i_remote_error;
      db_throttle_r <= i_db_throttle;
      remote_throttle_r <= i_remote_throttle;
      wired_drop_r <= i_wired_drop;
    end
  end

  function automatic logic [COUNT_W-1:0] saturate_add(input logic [COUNT_W-1:0] count,
                                                      input logic [COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // error status and location
  assign err_status_kept = wr_err_status ? err_status_r & ~i_pwdata[ERR_STATUS_W-1:0] : err_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ue_irq_en_r <= 1'b0;
      throttle_irq_en_r <= 1'b0;
      err_status_r <= '0;
      err_loc_r <= '0;
    end else begin
      if (wr_err_ctrl) ue_irq_en_r <= i_pwdata[0];
      if (wr_err_ctrl) throttle_irq_en_r <= i_pwdata[ERR_CTRL_THROTTLE_IRQ];

      err_status_r[STATUS_CE] <= err_status_kept[STATUS_CE] || ce_events_r != '0;
      err_status_r[STATUS_UE] <= err_status_kept[STATUS_UE] || ue_events_r != '0;

      // an error that meets the clearing write is recorded as the first of the new period
      if (err_status_kept == '0) err_loc_r <= ecc_any_r ? ecc_loc_r : '0;
    end
  end

  // counters, a clearing write restarts them at this cycle's events
  // the clear selects after the adder to keep the address decode off the carry chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_count_r <= '0;
      ue_count_r <= '0;
      drop_count_r <= '0;
      db_err_count_r <= '0;
      reg_err_count_r <= '0;
      sram_reads_r <= '0;
      sram_writes_r <= '0;
      wired_drop_count_r <= '0;
      remote_drop_count_r <= '0;
      remote_err_count_r <= '0;
      db_throttle_count_r <= '0;
      remote_throttle_count_r <= '0;
    end else begin
      ce_count_r <= wr_ce_count ? COUNT_W'(ce_events_r) : saturate_add(
          ce_count_r, COUNT_W'(ce_events_r)
      );
      ue_count_r <= wr_ue_count ? COUNT_W'(ue_events_r) : saturate_add(
          ue_count_r, COUNT_W'(ue_events_r)
      );
      drop_count_r <= wr_drop_count ? COUNT_W'(db_drop_r) : saturate_add(
          drop_count_r, COUNT_W'(db_drop_r)
      );
      db_err_count_r <= wr_db_err_count ? COUNT_W'(db_error_r) : saturate_add(
          db_err_count_r, COUNT_W'(db_error_r)
      );
      reg_err_count_r <= wr_reg_err_count ? COUNT_W'(reg_error_r) : saturate_add(
          reg_err_count_r, COUNT_W'(reg_error_r)
      );
      sram_reads_r <= wr_sram_reads ? COUNT_W'(reads_r) : sram_reads_r + COUNT_W'(reads_r);
      sram_writes_r <= wr_sram_writes ? COUNT_W'(writes_r) : sram_writes_r + COUNT_W'(writes_r);
      wired_drop_count_r <= wr_wired_drop_count ? COUNT_W'(wired_drop_r) : saturate_add(
          wired_drop_count_r, COUNT_W'(wired_drop_r)
      );
      remote_drop_count_r <= wr_remote_drop_count ? COUNT_W'(remote_drop_r) : saturate_add(
          remote_drop_count_r, COUNT_W'(remote_drop_r)
      );
      remote_err_count_r <= wr_remote_err_count ? COUNT_W'(remote_error_r) : saturate_add(
          remote_err_count_r, COUNT_W'(remote_error_r)
      );
      db_throttle_count_r <= wr_db_throttle_count ? COUNT_W'(db_throttle_r) : saturate_add(
          db_throttle_count_r, COUNT_W'(db_throttle_r)
      );
      remote_throttle_count_r <= wr_remote_throttle_count ? COUNT_W'(remote_throttle_r) :
          saturate_add(
          remote_throttle_count_r, COUNT_W'(remote_throttle_r)
      );
    end
  end

  // injection and idle limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b0;
      inject_r <= '0;
      bank_idle_r <= IDLE_RESET;
    end else begin
      if (wr_inject) begin
        inject_armed_r <= i_pwdata[INJ_ARMED_BIT];
        inject_r.first_bit <= i_pwdata[INJECT_BIT_W-1:0];
        inject_r.second_bit <= i_pwdata[INJ_SECOND_LSB+:INJECT_BIT_W];
        inject_r.bank <= i_pwdata[INJ_BANK_LSB+:BANK_W];
        inject_r.two_bits <= i_pwdata[INJ_TWO_BIT];
      end else if (inject_taken) begin
        inject_armed_r <= 1'b0;
      end
      if (wr_bank_idle) bank_idle_r <= i_pwdata[IDLE_LIMIT_W-1:0];
    end
  end

  // moderation prescaler, one tick every PRESCALE + 1 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      period_r <= '0;
      prescale_count_r <= '0;
      mod_tick_r <= 1'b0;
    end else begin
      if (wr_prescale) prescale_r <= i_pwdata[PRESCALE_W-1:0];
      // A new period is taken at each tick, so the running one ends at its old
      // length. A write in the last cycle of a period is passed straight on.
      mod_tick_r <= prescale_count_r == period_r;
      if (prescale_count_r == period_r) begin
        prescale_count_r <= '0;
        period_r <= wr_prescale ? i_pwdata[PRESCALE_W-1:0] : prescale_r;
      end else begin
        prescale_count_r <= prescale_count_r + 1'b1;
      end
    end
  end

  assign o_mod_tick = mod_tick_r;

  // rate prescaler
  // The count restarts at a tick and at a RATE_PRESCALE write. The tick flop
  // is loaded from the next count and period, so it is high in exactly the
  // cycles whose count equals the PRESCALE in force.
  assign rate_count_nxt = wr_rate_prescale || rate_tick_r ? '0 : rate_count_r + 1'b1;
  assign rate_prescale_nxt = wr_rate_prescale ? i_pwdata[PRESCALE_W-1:0] : rate_prescale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_prescale_r <= '0;
      rate_count_r <= '0;
      rate_tick_r <= 1'b1;
    end else begin
      rate_prescale_r <= rate_prescale_nxt;
      rate_count_r <= rate_count_nxt;
      rate_tick_r <= rate_count_nxt == rate_prescale_nxt;
    end
  end

  assign o_rate_tick = rate_tick_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_inject_valid[b] = inject_armed_r && int'(inject_r.bank) == b;
    end
  end

  assign o_inject.two_bits = inject_r.two_bits;
  assign o_inject.first_bit = inject_r.first_bit;
  assign o_inject.second_bit = inject_r.second_bit;
  assign o_idle_limit = bank_idle_r;
  assign o_err_irq = (err_status_r[STATUS_UE] && ue_irq_en_r)
      || (throttle_irq_en_r && (i_db_throttled != '0 || i_remote_throttled != '0));

  // read mux
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (i_paddr)
      CFG_ID: read_data = CFG_ID_VALUE;
      CFG_STATUS: begin
        read_data[STATUS_INIT_DONE]   = i_init_done;
        read_data[STATUS_SWAP_BUSY]   = i_swap_busy;
        read_data[STATUS_REMOTE_BUSY] = i_remote_busy;
      end
      CFG_ERR_CTRL: begin
        read_data[ERR_CTRL_UE_IRQ] = ue_irq_en_r;
        read_data[ERR_CTRL_THROTTLE_IRQ] = throttle_irq_en_r;
      end
      CFG_ERR_STATUS: read_data[ERR_STATUS_W-1:0] = err_status_r;
      CFG_ERR_LOC: read_data = err_loc_r;
      CFG_ERR_CE_COUNT: read_data = APB_DATA_W'(ce_count_r);
      CFG_ERR_UE_COUNT: read_data = APB_DATA_W'(ue_count_r);
      CFG_INJECT: begin
        read_data[INJECT_BIT_W-1:0] = inject_r.first_bit;
        read_data[INJ_SECOND_LSB+:INJECT_BIT_W] = inject_r.second_bit;
        read_data[INJ_BANK_LSB+:BANK_W] = inject_r.bank;
        read_data[INJ_TWO_BIT] = inject_r.two_bits;
        read_data[INJ_ARMED_BIT] = inject_armed_r;
      end
      CFG_DB_DROP_COUNT: read_data = APB_DATA_W'(drop_count_r);
      CFG_DB_ERR_COUNT: read_data = APB_DATA_W'(db_err_count_r);
      CFG_REG_ERR_COUNT: read_data = APB_DATA_W'(reg_err_count_r);
      CFG_BANK_IDLE: read_data[IDLE_LIMIT_W-1:0] = bank_idle_r;
      CFG_BANK_STATUS: read_data = APB_DATA_W'(gated);
      CFG_SRAM_READS: read_data = APB_DATA_W'(sram_reads_r);
      CFG_SRAM_WRITES: read_data = APB_DATA_W'(sram_writes_r);
      CFG_WIRED_DROP_COUNT: read_data = APB_DATA_W'(wired_drop_count_r);
      CFG_MOD_PRESCALE: read_data[PRESCALE_W-1:0] = prescale_r;
      CFG_REMOTE_DROP_COUNT: read_data = APB_DATA_W'(remote_drop_count_r);
      CFG_REMOTE_ERR_COUNT: read_data = APB_DATA_W'(remote_err_count_r);
      CFG_RATE_PRESCALE: read_data[PRESCALE_W-1:0] = rate_prescale_r;
      default: begin
        mapped = is_remote_en || limit_mapped;
        if (is_remote_en) read_data = remote_en_words[o_remote_en_index*APB_DATA_W+:APB_DATA_W];
        else read_data = limit_data;
      end
    endcase
  end

  // a unit answer that meets the quiescence hold waits until the hold ends
  assign o_pready = local_ready || (window_done_r && !i_hold);
  always_comb begin
    if (window_done_r && !i_hold) begin
      o_prdata  = i_pwrite ? '0 : window_rdata_r;
      o_pslverr = window_error_r;
    end else begin
      o_prdata  = access && !i_pwrite && !window ? read_data : '0;
      o_pslverr = access && (window || !mapped);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{i_pstrb, i_pprot};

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

  logic [NUM_BANKS-1:0] inject_valid_bits;
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) inject_valid_bits[b] = o_inject_valid[b];
  end

  assert property ($onehot0(inject_valid_bits))
  else $error("injection armed for two banks");

  assert property (wr_prescale && prescale_count_r == period_r |=> period_r == $past(
      i_pwdata[PRESCALE_W-1:0]
  ))
  else $error("prescale write in the last cycle of a period not taken into the next period");

  assert property (err_loc_r[LOC_VALID_BIT] |-> err_status_r != '0)
  else $error("error location kept with the status clear");

  assert property (i_psel && i_penable && !$past(
      i_psel && i_penable && !o_pready
  ) |-> $past(
      i_psel && !i_penable
  ))
  else $error("apb access phase without a setup phase");

  assert property (prescale_count_r <= period_r)
  else $error("prescaler count past its period");

  assert property (o_rate_tick == (rate_count_r == rate_prescale_r))
  else $error("rate tick out of step with its count");

  assert property (wr_rate_prescale |=> rate_count_r == '0)
  else $error("rate prescaler not restarted by its write");

  assert property ($onehot0(
      {
        o_db_limit_write.match_write,
        o_db_limit_write.cfg_write,
        o_db_limit_write.throttled_write,
        o_remote_limit_write.match_write,
        o_remote_limit_write.cfg_write,
        o_remote_limit_write.throttled_write
      }
  ))
  else $error("two limiter writes from one transfer");

  assert property (window_wait_r |-> !window_start)
  else $error("second window request while one is open");

  assert property (any_done |-> window_wait_r)
  else $error("unit answered with no request open");

  assert property (i_psel && i_penable && o_pready && o_pslverr |-> o_prdata == '0)
  else $error("error response with read data");
`endif

endmodule
