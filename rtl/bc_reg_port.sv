module bc_reg_port
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / WORD_BITS,
    localparam int BANK_BITS = $clog2(NUM_BANKS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic i_hold,
    output logic o_drained,

    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // beats are counted from awlen, so wlast is not needed
    input  logic                  i_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_wvalid,
    output logic                  o_wready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready,

    output logic [SLOT_W-1:0] o_lookup_slot,
    input  logic [FILE_W-1:0] i_lookup_file,

    output logic      o_req_valid,
    output bank_req_t o_req,
    input  logic      i_req_ready,

    input logic       i_resp_valid[NUM_BANKS],
    input bank_resp_t i_resp      [NUM_BANKS],

    output logic              o_complete_valid,
    output logic [FILE_W-1:0] o_complete_file,
    output logic [  ID_W-1:0] o_complete_id,

    output logic o_error,
    output logic o_busy
);

  localparam int LEN_W = 8;
  localparam int SIZE_W = 3;
  localparam int BURST_TYPE_W = 2;
  localparam int RESP_W = 2;
  localparam int MAX_READS = 8;
  localparam int MAX_WRITES = 8;
  localparam int COUNT_W = $clog2(MAX_READS + 1);
  localparam int ADDR_FIFO_DEPTH = 2;
  localparam int DATA_FIFO_DEPTH = 2;
  localparam int ARRAY_SHIFT = $clog2(ARRAY_BYTES);
  localparam int BEAT_SHIFT = 3;
  localparam logic [AXI_ADDR_W-1:0] ADDR_LIMIT = AXI_ADDR_W'(NUM_FILES * PAGE_BYTES);
  localparam logic [AXI_STRB_W-1:0] STRB_32 = AXI_STRB_W'(8'h0F);
  localparam logic [AXI_STRB_W-1:0] STRB_64 = '1;

  typedef enum logic [2:0] {
    ACT_ERROR,
    ACT_READ,
    ACT_ID_WRITE,
    ACT_REG_WRITE,
    ACT_WORD_WRITE,
    ACT_COMPLETE
  } action_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]     id;
    logic [AXI_ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]        len;
    logic [SIZE_W-1:0]       size;
    logic [BURST_TYPE_W-1:0] burst;
  } addr_beat_t;

  // strobe and identity checks are made as a beat is accepted, to keep them off
  // the path from the data queue to the push
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  strb_32;
    logic                  strb_64;
    logic                  ident_ok;
  } data_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [RESP_W-1:0]   resp;
  } write_resp_t;

  typedef struct packed {
    logic                write;
    logic [AXI_ID_W-1:0] id;
    logic [RESP_W-1:0]   resp;
    logic [LEN_W-1:0]    beats_left;
    action_e             action;
    op_kind_e            kind;
    file_reg_e           reg_sel;
    logic [BANK_W-1:0]   bank;
    logic [LOCAL_W-1:0]  local_file;
    logic [WORD_W-1:0]   word;
  } txn_t;

  // address and data queues
  logic ar_push;
  logic ar_full;
  logic ar_pop;
  logic ar_empty;
  addr_beat_t ar_head;
  logic aw_push;
  logic aw_full;
  logic aw_pop;
  logic aw_empty;
  addr_beat_t aw_head;
  logic w_push;
  logic w_full;
  logic w_pop;
  logic w_empty;
  data_beat_t w_head;
  logic b_push;
  logic b_full;
  logic b_pop;
  logic b_empty;
  write_resp_t b_entry;
  write_resp_t b_head;
  data_beat_t w_beat;

  logic [COUNT_W-1:0] reads_open_r;
  logic [COUNT_W-1:0] writes_open_r;
  logic r_done;

  assign ar_push         = i_arvalid && o_arready;
  assign aw_push         = i_awvalid && o_awready;
  assign w_push          = i_wvalid && o_wready;
  assign b_pop           = o_bvalid && i_bready;

  assign w_beat.data     = i_wdata;
  assign w_beat.strb_32  = i_wstrb == STRB_32;
  assign w_beat.strb_64  = i_wstrb == STRB_64;
  assign w_beat.ident_ok = i_wdata[31:0] != '0 && i_wdata[31:0] < 32'(NUM_IDS);
  assign r_done          = o_rvalid && i_rready && o_rlast;

  assign o_arready       = i_enable && !i_hold && !ar_full && reads_open_r != COUNT_W'(MAX_READS);
  assign o_awready       = i_enable && !i_hold && !aw_full && writes_open_r != COUNT_W'(MAX_WRITES);
  assign o_wready        = i_enable && !w_full;

  bc_reg_fifo #(
      .DEPTH(ADDR_FIFO_DEPTH),
      .WIDTH($bits(addr_beat_t))
  ) u_ar_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ar_push),
      .i_push_data({i_arid, i_araddr, i_arlen, i_arsize, i_arburst}),
      .o_full     (ar_full),
      .i_pop      (ar_pop),
      .o_pop_data (ar_head),
      .o_empty    (ar_empty)
  );

  bc_reg_fifo #(
      .DEPTH(ADDR_FIFO_DEPTH),
      .WIDTH($bits(addr_beat_t))
  ) u_aw_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (aw_push),
      .i_push_data({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}),
      .o_full     (aw_full),
      .i_pop      (aw_pop),
      .o_pop_data (aw_head),
      .o_empty    (aw_empty)
  );

  bc_reg_fifo #(
      .DEPTH(DATA_FIFO_DEPTH),
      .WIDTH($bits(data_beat_t))
  ) u_w_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (w_push),
      .i_push_data(w_beat),
      .o_full     (w_full),
      .i_pop      (w_pop),
      .o_pop_data (w_head),
      .o_empty    (w_empty)
  );

  // one entry per open write is enough, because awready drops at MAX_WRITES
  bc_reg_fifo #(
      .DEPTH(MAX_WRITES),
      .WIDTH($bits(write_resp_t))
  ) u_b_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (b_push),
      .i_push_data(b_entry),
      .o_full     (b_full),
      .i_pop      (b_pop),
      .o_pop_data (b_head),
      .o_empty    (b_empty)
  );

  // the response field is forced while not valid, because the queue entries have no reset
  assign o_bvalid = !b_empty;
  assign o_bid    = b_head.id;
  assign o_bresp  = o_bvalid ? b_head.resp : AXI_RESP_OKAY;

  // open transactions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r  <= '0;
      writes_open_r <= '0;
    end else begin
      if (ar_push && !r_done) reads_open_r <= reads_open_r + 1'b1;
      else if (r_done && !ar_push) reads_open_r <= reads_open_r - 1'b1;
      if (aw_push && !b_pop) writes_open_r <= writes_open_r + 1'b1;
      else if (b_pop && !aw_push) writes_open_r <= writes_open_r - 1'b1;
    end
  end

  assign o_busy = reads_open_r != '0 || writes_open_r != '0 || !w_empty;

  // request selection
  // an idle engine is picked ahead of one on its last beat, so a read that waits
  // for response space never holds up a write, and the reverse
  logic prefer_write_r;
  logic read_open;
  logic write_open;
  logic read_eligible;
  logic write_eligible;
  logic pick_write;
  logic pick_valid;
  addr_beat_t pick;
  txn_t rd_txn_r;
  txn_t wr_txn_r;
  logic rd_valid_r;
  logic wr_valid_r;

  assign read_open = !rd_valid_r || rd_txn_r.beats_left == '0;
  assign write_open = !wr_valid_r || wr_txn_r.beats_left == '0;
  assign read_eligible = !ar_empty && read_open;
  assign write_eligible = !aw_empty && write_open;

  always_comb begin
    if (read_eligible && write_eligible && rd_valid_r != wr_valid_r) pick_write = rd_valid_r;
    else pick_write = write_eligible && (!read_eligible || prefer_write_r);
  end

  assign pick_valid = read_eligible || write_eligible;
  assign pick = pick_write ? aw_head : ar_head;
  assign o_lookup_slot = pick.addr[PAGE_W+:SLOT_W];

  // address decode
  logic [PAGE_W-1:0] offset;
  logic [PAGE_W-1:0] array_base;
  logic [WORD_W-1:0] array_word;
  logic read_ok;
  logic write_ok;
  logic wide;
  logic shape_ok;
  logic burst_ok;
  op_kind_e read_kind;
  op_kind_e write_kind;
  action_e write_action;
  file_reg_e reg_sel;
  logic [RESP_W-1:0] decode_resp;

  assign offset = pick.addr[PAGE_W-1:0];
  assign array_base = {offset[PAGE_W-1:ARRAY_SHIFT], ARRAY_SHIFT'(0)};
  assign array_word = offset[ARRAY_SHIFT-1:BEAT_SHIFT];

  always_comb begin
    read_ok = 1'b0;
    write_ok = 1'b0;
    wide = 1'b0;
    read_kind = OP_REG_READ;
    write_kind = OP_REG_WRITE;
    write_action = ACT_ERROR;
    reg_sel = FREG_THRESHOLD;
    case (offset)
      REG_CLAIM: begin
        read_ok   = 1'b1;
        read_kind = OP_CLAIM;
      end
      REG_TOP: begin
        read_ok   = 1'b1;
        read_kind = OP_TOP;
      end
      REG_THRESHOLD, REG_DELIVER: begin
        read_ok = 1'b1;
        write_ok = 1'b1;
        write_action = ACT_REG_WRITE;
        reg_sel = (offset == REG_DELIVER) ? FREG_DELIVER : FREG_THRESHOLD;
      end
      REG_SET_PEND: begin
        write_ok = 1'b1;
        write_action = ACT_ID_WRITE;
        write_kind = OP_SET;
      end
      REG_CLEAR_PEND: begin
        write_ok = 1'b1;
        write_action = ACT_ID_WRITE;
        write_kind = OP_CLEAR;
      end
      REG_SET_EN: begin
        write_ok = 1'b1;
        write_action = ACT_ID_WRITE;
        write_kind = OP_SET_EN;
      end
      REG_CLEAR_EN: begin
        write_ok = 1'b1;
        write_action = ACT_ID_WRITE;
        write_kind = OP_CLEAR_EN;
      end
      REG_COMPLETE: begin
        write_ok = 1'b1;
        write_action = ACT_COMPLETE;
      end
      default: begin
        wide = 1'b1;
        case (array_base)
          REG_PEND_ARRAY: begin
            read_ok = 1'b1;
            read_kind = OP_READ_PEND;
            write_ok = 1'b1;
            write_action = ACT_WORD_WRITE;
            write_kind = OP_WRITE_PEND;
          end
          REG_EN_ARRAY: begin
            read_ok = 1'b1;
            read_kind = OP_READ_EN;
            write_ok = 1'b1;
            write_action = ACT_WORD_WRITE;
            write_kind = OP_WRITE_EN;
          end
          REG_TAKE_ARRAY: begin
            read_ok   = 1'b1;
            read_kind = OP_TAKE_PEND;
          end
          REG_RESTORE_ARRAY: begin
            write_ok = 1'b1;
            write_action = ACT_WORD_WRITE;
            write_kind = OP_SET;
          end
          default: ;
        endcase
      end
    endcase
  end

  // access rules
  always_comb begin
    burst_ok = pick.burst == AXI_BURST_INCR || (pick.burst == AXI_BURST_FIXED && pick.len == '0);
    if (wide) begin
      shape_ok = pick.size == AXI_SIZE_8B && burst_ok && offset[BEAT_SHIFT-1:0] == '0
                 && (LEN_W + 1)'(array_word) + (LEN_W + 1)'(pick.len)
                 < (LEN_W + 1)'(WORDS_PER_FILE);
    end else begin
      shape_ok = pick.size == AXI_SIZE_4B && pick.len == '0 && burst_ok;
    end

    if (pick.addr >= ADDR_LIMIT) decode_resp = AXI_RESP_DECERR;
    else if (shape_ok && (pick_write ? write_ok : read_ok)) decode_resp = AXI_RESP_OKAY;
    else decode_resp = AXI_RESP_SLVERR;
  end

  // decoded transaction
  txn_t txn_nxt;
  logic rd_load;
  logic wr_load;
  logic rd_done;
  logic wr_done;

  always_comb begin
    txn_nxt.write      = pick_write;
    txn_nxt.id         = pick.id;
    txn_nxt.resp       = decode_resp;
    txn_nxt.beats_left = pick.len;
    txn_nxt.action     = ACT_ERROR;
    txn_nxt.kind       = pick_write ? write_kind : read_kind;
    txn_nxt.reg_sel    = reg_sel;
    txn_nxt.bank       = file_bank(i_lookup_file, BANK_BITS);
    txn_nxt.local_file = file_local(i_lookup_file, BANK_BITS);
    txn_nxt.word       = wide ? array_word : '0;
    if (decode_resp == AXI_RESP_OKAY) txn_nxt.action = pick_write ? write_action : ACT_READ;
  end

  assign rd_load = pick_valid && !pick_write && (!rd_valid_r || rd_done);
  assign wr_load = pick_valid && pick_write && (!wr_valid_r || wr_done);
  assign ar_pop  = rd_load;
  assign aw_pop  = wr_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r     <= 1'b0;
      wr_valid_r     <= 1'b0;
      prefer_write_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_load || (rd_valid_r && !rd_done);
      wr_valid_r <= wr_load || (wr_valid_r && !wr_done);
      if (rd_load || wr_load) prefer_write_r <= !pick_write;
    end
  end

  // read engine
  logic alloc_ready;
  logic [TAG_W-1:0] alloc_tag;
  logic rd_last;
  logic rd_push;
  logic rd_go;
  logic push_write;

  assign rd_last = rd_txn_r.beats_left == '0;
  assign rd_push = rd_valid_r && alloc_ready && rd_txn_r.action == ACT_READ;
  assign rd_go = rd_valid_r && alloc_ready
                 && (rd_txn_r.action != ACT_READ || (!push_write && i_req_ready));
  assign rd_done = rd_go && rd_last;

  always_ff @(posedge i_clk) begin
    if (rd_load) begin
      rd_txn_r <= txn_nxt;
    end else if (rd_go) begin
      rd_txn_r.beats_left <= rd_txn_r.beats_left - 1'b1;
      rd_txn_r.word       <= rd_txn_r.word + 1'b1;
    end
  end

  bc_reg_read_buffer #(
      .NUM_BANKS(NUM_BANKS)
  ) u_read_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(rd_go),
      .i_alloc_done (rd_txn_r.action == ACT_ERROR),
      .i_alloc_resp (rd_txn_r.resp),
      .i_alloc_last (rd_last),
      .i_alloc_id   (rd_txn_r.id),
      .o_alloc_ready(alloc_ready),
      .o_alloc_tag  (alloc_tag),
      .i_resp_valid (i_resp_valid),
      .i_resp       (i_resp),
      .o_rid        (o_rid),
      .o_rdata      (o_rdata),
      .o_rresp      (o_rresp),
      .o_rlast      (o_rlast),
      .o_rvalid     (o_rvalid),
      .i_rready     (i_rready)
  );

  // write engine
  logic wr_last;
  logic wr_beat;
  logic wr_wants_push;
  logic wr_push;
  logic wr_go;
  logic strobe_ok;
  logic strobe_bad_r;

  assign wr_last   = wr_txn_r.beats_left == '0;
  assign wr_beat   = wr_valid_r && !w_empty;
  assign strobe_ok = (wr_txn_r.action == ACT_WORD_WRITE) ? w_head.strb_64 : w_head.strb_32;

  always_comb begin
    unique case (wr_txn_r.action)
      ACT_ID_WRITE: wr_wants_push = strobe_ok && w_head.ident_ok;
      ACT_REG_WRITE, ACT_WORD_WRITE: wr_wants_push = strobe_ok;
      default: wr_wants_push = 1'b0;
    endcase
  end

  assign wr_push = wr_beat && wr_wants_push;
  assign wr_go   = wr_beat && (!wr_wants_push || (push_write && i_req_ready));
  assign wr_done = wr_go && wr_last;
  assign w_pop   = wr_go;

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_txn_r <= txn_nxt;
    end else if (wr_go) begin
      wr_txn_r.beats_left <= wr_txn_r.beats_left - 1'b1;
      wr_txn_r.word       <= wr_txn_r.word + 1'b1;
    end
  end

  // a write is answered once every one of its operations is queued
  always_ff @(posedge i_clk) begin
    if (wr_load) strobe_bad_r <= 1'b0;
    else if (wr_go && !strobe_ok) strobe_bad_r <= 1'b1;
  end

  always_comb begin
    b_entry.id = wr_txn_r.id;
    if (wr_txn_r.resp != AXI_RESP_OKAY) b_entry.resp = wr_txn_r.resp;
    else if (strobe_bad_r || !strobe_ok) b_entry.resp = AXI_RESP_SLVERR;
    else b_entry.resp = AXI_RESP_OKAY;
  end

  assign b_push = wr_done;

  // drain for a guest swap
  // An accepted address still in its queue counts as well, because it has not
  // been looked up yet and must reach the file that was in the slot.
  logic read_unpushed;
  logic write_unpushed;

  assign read_unpushed = rd_valid_r && rd_txn_r.action == ACT_READ;
  assign write_unpushed = wr_valid_r && (wr_txn_r.action == ACT_ID_WRITE
      || wr_txn_r.action == ACT_REG_WRITE || wr_txn_r.action == ACT_WORD_WRITE);
  assign o_drained = ar_empty && aw_empty && !read_unpushed && !write_unpushed;

  // push arbitration
  // the grant is held while the router is not ready, so the pushed operation
  // stays stable until it is taken
  logic hold_r;
  logic held_write_r;
  logic push_prefer_write_r;

  always_comb begin
    if (hold_r) push_write = held_write_r;
    else push_write = wr_push && (!rd_push || push_prefer_write_r);
  end

  assign o_req_valid = rd_push || wr_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r              <= 1'b0;
      held_write_r        <= 1'b0;
      push_prefer_write_r <= 1'b0;
    end else begin
      hold_r       <= o_req_valid && !i_req_ready;
      held_write_r <= push_write;
      if (o_req_valid && i_req_ready) push_prefer_write_r <= !push_write;
    end
  end

  // bank operation
  always_comb begin
    if (push_write) begin
      o_req.bank          = wr_txn_r.bank;
      o_req.op.kind       = wr_txn_r.kind;
      o_req.op.local_file = wr_txn_r.local_file;
      o_req.op.word       = wr_txn_r.word;
      o_req.op.data       = w_head.data;
      o_req.op.reg_sel    = wr_txn_r.reg_sel;
      o_req.op.tag        = '0;
      o_req.op.sets       = (wr_txn_r.kind == OP_SET) ? SET_COUNT_W'(1) : '0;
      o_req.op.from_reg   = 1'b1;
      if (wr_txn_r.action == ACT_ID_WRITE) begin
        o_req.op.word = w_head.data[ID_W-1:BIT_W];
        o_req.op.data = DATA_W'(1) << w_head.data[BIT_W-1:0];
      end else if (wr_txn_r.action == ACT_REG_WRITE) begin
        if (wr_txn_r.reg_sel == FREG_THRESHOLD) o_req.op.data = DATA_W'(w_head.data[ID_W-1:0]);
        else o_req.op.data = DATA_W'(w_head.data[0]);
      end
    end else begin
      o_req.bank          = rd_txn_r.bank;
      o_req.op.kind       = rd_txn_r.kind;
      o_req.op.local_file = rd_txn_r.local_file;
      o_req.op.word       = rd_txn_r.word;
      o_req.op.data       = '0;
      o_req.op.reg_sel    = rd_txn_r.reg_sel;
      o_req.op.tag        = alloc_tag;
      o_req.op.sets       = '0;
      o_req.op.from_reg   = 1'b1;
    end
  end

  // completion and error pulses
  // both engines can end a transaction with an error in one cycle, so errors
  // wait in a small backlog and leave one a cycle
  logic rd_error;
  logic wr_error;
  logic [2:0] error_total;
  logic [1:0] error_backlog_r;

  assign rd_error = rd_done && rd_txn_r.resp != AXI_RESP_OKAY;
  assign wr_error = wr_done && b_entry.resp != AXI_RESP_OKAY;
  assign error_total = 3'(error_backlog_r) + 3'(rd_error) + 3'(wr_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_complete_valid <= 1'b0;
      o_error          <= 1'b0;
      error_backlog_r  <= '0;
    end else begin
      o_complete_valid <= wr_go && wr_txn_r.action == ACT_COMPLETE && strobe_ok;
      o_error          <= error_total != '0;
      error_backlog_r  <= 2'(error_total - 3'(error_total != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_go) begin
      o_complete_file <= w_head.data[CLAIM_FILE_LSB+:FILE_W];
      o_complete_id   <= w_head.data[CLAIM_ID_LSB+:ID_W];
    end
  end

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

  // handshakes
  assert property (o_req_valid && !i_req_ready |=> o_req_valid && $stable(o_req));
  assert property (o_bvalid && !i_bready |=> o_bvalid && $stable({o_bid, o_bresp}));
  assert property (!i_enable |-> !o_arready && !o_awready && !o_wready);
  assert property (i_hold |-> !o_arready && !o_awready);
  assert property (o_drained |-> !o_req_valid);

  // open transaction limits
  assert property (reads_open_r <= COUNT_W'(MAX_READS) && writes_open_r <= COUNT_W'(MAX_WRITES));
  assert property (b_push |-> !b_full);
  assert property (b_pop |-> writes_open_r != '0);
  assert property (r_done |-> reads_open_r != '0);

  // operations name a legal row
  assert property (o_req_valid |-> 32'(o_req.op.word) < WORDS_PER_FILE
                   && 32'(o_req.bank) < NUM_BANKS);
  assert property (rd_valid_r |-> !rd_txn_r.write && (rd_txn_r.action == ACT_READ
                   || rd_txn_r.action == ACT_ERROR));
  assert property (wr_valid_r |-> wr_txn_r.write && wr_txn_r.action != ACT_READ);
  assert property (hold_r |-> (held_write_r ? wr_push : rd_push));
  assert property (error_total <= 3'd3);
`endif

endmodule
