package bc_pkg;

  // full-size organization
  localparam int NUM_CORES = 128;
  localparam int FILES_PER_CORE = 4;
  localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE;
  localparam int NUM_IDS = 1024;
  localparam int WORD_BITS = 64;
  localparam int WORDS_PER_FILE = NUM_IDS / WORD_BITS;
  localparam int NUM_BANKS = 8;
  localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS;
  localparam int ROWS_PER_BANK = FILES_PER_BANK * WORDS_PER_FILE;
  localparam int NUM_WIRED = 256;
  localparam int NUM_CORE_SETS = 16;
  localparam int WINDOW_ROWS = 4;

  // Field widths are fixed at the full size. Reduced builds keep these types and
  // leave the upper bits of each field at zero.
  localparam int FILE_W = 9;
  localparam int SLOT_W = FILE_W;
  localparam int CORE_W = 7;
  localparam int ID_W = 10;
  localparam int WORD_W = 4;
  localparam int BIT_W = 6;
  localparam int BANK_W = 3;
  localparam int LOCAL_W = 6;
  localparam int ROW_W = LOCAL_W + WORD_W;
  localparam int DATA_W = 64;
  localparam int CHECK_W = 8;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int ROW_BITS = 2 * CODE_W;
  localparam int SET_COUNT_W = 4;
  localparam int TAG_W = 5;
  localparam int SUMMARY_W = 16;

  // bus widths
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 8;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // AXI encodings
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [2:0] AXI_SIZE_4B = 3'd2;
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;

  // page layout of both AXI ports
  localparam int PAGE_W = 12;
  localparam int PAGE_BYTES = 1 << PAGE_W;

  // doorbell page
  localparam logic [PAGE_W-1:0] DB_SET = 12'h000;

  // register page of a slot
  localparam logic [PAGE_W-1:0] REG_CLAIM = 12'h000;
  localparam logic [PAGE_W-1:0] REG_TOP = 12'h008;
  localparam logic [PAGE_W-1:0] REG_THRESHOLD = 12'h010;
  localparam logic [PAGE_W-1:0] REG_DELIVER = 12'h018;
  localparam logic [PAGE_W-1:0] REG_SET_PEND = 12'h020;
  localparam logic [PAGE_W-1:0] REG_CLEAR_PEND = 12'h028;
  localparam logic [PAGE_W-1:0] REG_SET_EN = 12'h030;
  localparam logic [PAGE_W-1:0] REG_CLEAR_EN = 12'h038;
  localparam logic [PAGE_W-1:0] REG_COMPLETE = 12'h040;
  localparam logic [PAGE_W-1:0] REG_PEND_ARRAY = 12'h100;
  localparam logic [PAGE_W-1:0] REG_EN_ARRAY = 12'h180;
  localparam logic [PAGE_W-1:0] REG_TAKE_ARRAY = 12'h200;
  localparam logic [PAGE_W-1:0] REG_RESTORE_ARRAY = 12'h280;
  localparam int ARRAY_BYTES = 128;

  // claim and top result fields
  localparam int CLAIM_ID_LSB = 0;
  localparam int CLAIM_FILE_LSB = 16;

  // configuration registers
  localparam logic [APB_ADDR_W-1:0] CFG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] CFG_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] CFG_ERR_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] CFG_ERR_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] CFG_ERR_LOC = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] CFG_ERR_CE_COUNT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] CFG_ERR_UE_COUNT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] CFG_INJECT = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] CFG_DB_DROP_COUNT = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] CFG_DB_ERR_COUNT = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] CFG_REG_ERR_COUNT = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] CFG_BANK_IDLE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] CFG_BANK_STATUS = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] CFG_SRAM_READS = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] CFG_SRAM_WRITES = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] CFG_WIRED_DROP_COUNT = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] CFG_MOD_PRESCALE = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] CFG_REMOTE_DROP_COUNT = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] CFG_REMOTE_ERR_COUNT = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] CFG_REMOTE_EN_BASE = 16'h0080;
  localparam int REMOTE_EN_REGS = 16;
  localparam int REMOTE_EN_INDEX_W = $clog2(REMOTE_EN_REGS);
  localparam logic [APB_ADDR_W-1:0] CFG_RATE_PRESCALE = 16'h005C;
  localparam logic [APB_DATA_W-1:0] CFG_ID_VALUE = 32'h4243_0100;

  // STATUS bits
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_SWAP_BUSY = 1;
  localparam int STATUS_REMOTE_BUSY = 2;

  // field widths of the configuration registers
  localparam int IDLE_LIMIT_W = 8;
  localparam int INJECT_BIT_W = 8;
  localparam int ERR_STATUS_W = 2;

  // ERR_CTRL bits
  localparam int ERR_CTRL_UE_IRQ = 0;
  localparam int ERR_CTRL_THROTTLE_IRQ = 1;

  // Unit windows of the configuration port. Each window holds one 32-bit
  // register per index, at the window base plus four times the index.
  localparam int CFG_WINDOW_W = 12;
  localparam logic [APB_ADDR_W-1:0] CFG_MOD_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] CFG_SLOT_FILE_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] CFG_SWAP = 16'h2800;
  localparam logic [APB_ADDR_W-1:0] CFG_CORE_SET_BASE = 16'h3000;
  localparam logic [APB_ADDR_W-1:0] CFG_ROUTE_BASE = 16'h4000;

  // rate limiting
  // Each doorbell port has a window of limiter registers, answered without
  // wait states. Offsets are taken within the window.
  localparam int DEVICE_ID_W = 16;
  localparam int NUM_LIMITERS = 32;
  localparam int LIMITER_W = $clog2(NUM_LIMITERS);
  localparam int RATE_W = 8;
  localparam int BURST_W = 10;
  localparam int LIMIT_WINDOW_W = 10;
  localparam logic [APB_ADDR_W-1:0] CFG_DB_LIMIT_BASE = 16'h5000;
  localparam logic [APB_ADDR_W-1:0] CFG_RD_LIMIT_BASE = 16'h5400;
  localparam logic [LIMIT_WINDOW_W-1:0] LIMIT_MATCH_OFFSET = 10'h000;
  localparam logic [LIMIT_WINDOW_W-1:0] LIMIT_CFG_OFFSET = 10'h080;
  localparam logic [LIMIT_WINDOW_W-1:0] LIMIT_TOKENS_OFFSET = 10'h100;
  localparam logic [LIMIT_WINDOW_W-1:0] LIMIT_THROTTLED_OFFSET = 10'h180;
  localparam logic [LIMIT_WINDOW_W-1:0] LIMIT_THROTTLE_COUNT_OFFSET = 10'h184;
  localparam int LIMIT_VALUE_LSB = 0;
  localparam int LIMIT_MASK_LSB = 16;
  localparam int LIMIT_ENABLE_BIT = 0;
  localparam int LIMIT_RATE_LSB = 8;
  localparam int LIMIT_BURST_LSB = 16;

  // limiter table access of the configuration port, one for each doorbell port
  typedef struct packed {
    logic match_write;
    logic cfg_write;
    logic throttled_write;
    logic [LIMITER_W-1:0] index;
    logic [DEVICE_ID_W-1:0] value;
    logic [DEVICE_ID_W-1:0] mask;
    logic enable;
    logic [RATE_W-1:0] rate;
    logic [BURST_W-1:0] burst;
    logic [NUM_LIMITERS-1:0] clear;
  } limit_write_t;

  typedef struct packed {
    logic [DEVICE_ID_W-1:0] value;
    logic [DEVICE_ID_W-1:0] mask;
    logic enable;
    logic [RATE_W-1:0] rate;
    logic [BURST_W-1:0] burst;
    logic [BURST_W-1:0] tokens;
  } limit_read_t;

  // MODERATION register of a file
  localparam int MOD_URGENCY_LSB = 0;
  localparam int MOD_COUNT_LSB = 12;
  localparam int MOD_COUNT_W = 4;
  localparam int MOD_TIMER_LSB = 16;
  localparam int MOD_TIMER_W = 12;
  localparam int PRESCALE_W = 16;

  // SWAP register
  localparam int SWAP_FIRST_LSB = 0;
  localparam int SWAP_SECOND_LSB = 16;
  localparam int SWAP_BUSY_BIT = 31;

  // CORE_SET registers, four words of 32 cores per set
  localparam int CORE_SET_WORDS = 4;

  // ROUTE register of a wired source
  localparam int ROUTE_ENABLE_BIT = 0;
  localparam int ROUTE_LEVEL_BIT = 1;
  localparam int ROUTE_INVERT_BIT = 2;
  localparam int ROUTE_STEER_BIT = 3;
  localparam int ROUTE_ID_LSB = 4;
  localparam int ROUTE_FILE_LSB = 16;
  localparam int ROUTE_SET_LSB = 16;
  localparam int ROUTE_SLOT_LSB = 20;
  localparam int CORE_SET_W = 4;
  localparam int SLOT_IN_CORE_W = 2;
  localparam int WIRED_W = 8;

  // bank operations
  typedef enum logic [3:0] {
    OP_SET        = 4'd0,
    OP_CLEAR      = 4'd1,
    OP_SET_EN     = 4'd2,
    OP_CLEAR_EN   = 4'd3,
    OP_WRITE_PEND = 4'd4,
    OP_WRITE_EN   = 4'd5,
    OP_READ_PEND  = 4'd6,
    OP_READ_EN    = 4'd7,
    OP_TAKE_PEND  = 4'd8,
    OP_CLAIM      = 4'd9,
    OP_TOP        = 4'd10,
    OP_REG_WRITE  = 4'd11,
    OP_REG_READ   = 4'd12
  } op_kind_e;

  typedef enum logic {
    FREG_THRESHOLD = 1'b0,
    FREG_DELIVER   = 1'b1
  } file_reg_e;

  // data carries the mask of set and clear operations, the word of writes and
  // the value of a file register write
  typedef struct packed {
    op_kind_e kind;
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic [DATA_W-1:0] data;
    file_reg_e reg_sel;
    logic [TAG_W-1:0] tag;
    logic [SET_COUNT_W-1:0] sets;
    logic from_reg;
  } bank_op_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    bank_op_t op;
  } bank_req_t;

  // row update from the write stage
  typedef struct packed {
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic nonzero;
    logic multi;
    logic [BIT_W-1:0] best_bit;
    logic rescan;
    logic [SET_COUNT_W-1:0] sets;
  } row_update_t;

  typedef struct packed {
    logic [LOCAL_W-1:0] local_file;
    file_reg_e reg_sel;
    logic [ID_W-1:0] value;
  } file_reg_write_t;

  typedef struct packed {
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0]  word;
  } rescan_req_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [DATA_W-1:0] data;
  } bank_resp_t;

  // SECDED events
  typedef enum logic [1:0] {
    ECC_NONE   = 2'd0,
    ECC_SINGLE = 2'd1,
    ECC_DOUBLE = 2'd2
  } ecc_kind_e;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    ecc_kind_e pend_kind;
    ecc_kind_e en_kind;
  } ecc_event_t;

  typedef struct packed {
    logic two_bits;
    logic [7:0] first_bit;
    logic [7:0] second_bit;
  } ecc_inject_t;

  // line event to the line router
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic level;
  } line_event_t;

  // request of the configuration port to a unit window
  typedef struct packed {
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } cfg_req_t;

  // route table entry
  typedef struct packed {
    logic [SLOT_IN_CORE_W-1:0] slot;
    logic [CORE_SET_W-1:0] core_set;
    logic [FILE_W-1:0] file;
    logic [ID_W-1:0] id;
    logic steer;
    logic invert;
    logic level;
    logic enable;
  } route_t;

  // wired message on its way from the arbiter to a bank
  // steering sets no_member when the core set is empty, and the gateway then
  // drops the message
  typedef struct packed {
    logic [WIRED_W-1:0] source;
    logic no_member;
    logic level;
    logic steer;
    logic [CORE_SET_W-1:0] core_set;
    logic [SLOT_IN_CORE_W-1:0] slot_in_core;
    logic [CORE_W-1:0] core;
    logic [FILE_W-1:0] file;
    logic [ID_W-1:0] id;
  } wired_msg_t;

  // file placement
  function automatic logic [BANK_W-1:0] file_bank(input logic [FILE_W-1:0] file,
                                                  input int bank_bits);
    logic [BANK_W-1:0] bank;
    bank = '0;
    if (bank_bits > 0) begin
      for (int chunk = 0; chunk < FILE_W; chunk += bank_bits) begin
        for (int b = 0; b < bank_bits; b++) begin
          if (chunk + b < FILE_W) bank[b] ^= file[chunk+b];
        end
      end
    end
    return bank;
  endfunction

  function automatic logic [LOCAL_W-1:0] file_local(input logic [FILE_W-1:0] file,
                                                    input int bank_bits);
    return LOCAL_W'(file >> bank_bits);
  endfunction

  function automatic logic [FILE_W-1:0] file_of(
      input logic [BANK_W-1:0] bank, input logic [LOCAL_W-1:0] local_file, input int bank_bits);
    logic [FILE_W-1:0] file;
    logic [BANK_W-1:0] fold;
    file = FILE_W'(local_file) << bank_bits;
    fold = file_bank(file, bank_bits) ^ bank;
    for (int b = 0; b < BANK_W; b++) begin
      if (b < bank_bits) file[b] = fold[b];
    end
    return file;
  endfunction

  // SECDED check columns of the data bits
  // hsiao columns are the 56 weight-3 patterns in increasing order, then the
  // eight rotations of 8'h1f, so every check bit covers 26 data bits. it runs
  // at elaboration only and is kept out of coverage.
  /* verilator coverage_off */
  function automatic logic [DATA_W-1:0][CHECK_W-1:0] ecc_columns();
    logic [DATA_W-1:0][CHECK_W-1:0] columns;
    int count;
    int used;
    columns = '0;
    used = 0;
    for (int value = 0; value < 2 ** CHECK_W; value++) begin
      count = 0;
      for (int c = 0; c < CHECK_W; c++) count += (value >> c) & 1;
      if (count == 3 && used < DATA_W - CHECK_W) begin
        columns[used] = CHECK_W'(value);
        used++;
      end
    end
    for (int r = 0; r < CHECK_W; r++) begin
      columns[used+r] = CHECK_W'((16'h001f << r) | (16'h001f >> (CHECK_W - r)));
    end
    return columns;
  endfunction
  /* verilator coverage_on */

endpackage
