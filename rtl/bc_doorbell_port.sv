module bc_doorbell_port
  import bc_pkg::*;
#(
    parameter  int NUM_CORES      = bc_pkg::NUM_CORES,
    parameter  int FILES_PER_CORE = bc_pkg::FILES_PER_CORE,
    parameter  int NUM_IDS        = bc_pkg::NUM_IDS,
    parameter  int NUM_BANKS      = bc_pkg::NUM_BANKS,
    parameter  bit REMOTE         = 1'b0,
    parameter  int NUM_LIMITERS   = bc_pkg::NUM_LIMITERS,
    localparam int NUM_FILES      = NUM_CORES * FILES_PER_CORE
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic      [   AXI_ID_W-1:0] i_awid,
    input  logic      [ AXI_ADDR_W-1:0] i_awaddr,
    input  logic      [            7:0] i_awlen,
    input  logic      [            2:0] i_awsize,
    input  logic      [            1:0] i_awburst,
    input  logic      [DEVICE_ID_W-1:0] i_awuser,
    input  logic                        i_awvalid,
    output logic                        o_awready,
    input  logic      [ AXI_DATA_W-1:0] i_wdata,
    input  logic      [ AXI_STRB_W-1:0] i_wstrb,
    input  logic                        i_wlast,
    input  logic                        i_wvalid,
    output logic                        o_wready,
    output logic      [   AXI_ID_W-1:0] o_bid,
    output logic      [            1:0] o_bresp,
    output logic                        o_bvalid,
    input  logic                        i_bready,
    input  logic      [   AXI_ID_W-1:0] i_arid,
    input  logic      [ AXI_ADDR_W-1:0] i_araddr,
    input  logic      [            7:0] i_arlen,
    input  logic      [            2:0] i_arsize,
    input  logic      [            1:0] i_arburst,
    input  logic                        i_arvalid,
    output logic                        o_arready,
    output logic      [   AXI_ID_W-1:0] o_rid,
    output logic      [ AXI_DATA_W-1:0] o_rdata,
    output logic      [            1:0] o_rresp,
    output logic                        o_rlast,
    output logic                        o_rvalid,
    input  logic                        i_rready,
    input  logic                        i_enable,
    output logic                        o_req_valid,
    output bank_req_t                   o_req,
    input  logic                        i_req_ready,
    output logic                        o_drop,
    output logic                        o_error,
    output logic                        o_throttle,
    output logic                        o_busy,

    // rate limiting
    input  logic                                    i_limit_tick,
    input  logic                                    i_limit_fill,
    input  limit_write_t                            i_limit_write,
    input  logic         [           LIMITER_W-1:0] i_limit_read_index,
    output limit_read_t                             o_limit_read,
    output logic         [bc_pkg::NUM_LIMITERS-1:0] o_throttled,

    // remote access check
    input  logic [REMOTE_EN_INDEX_W-1:0] i_remote_en_index,
    input  logic                         i_remote_en_write,
    input  logic [       APB_DATA_W-1:0] i_remote_en_wdata,
    output logic [        NUM_FILES-1:0] o_remote_en,
    output logic                         o_remote_busy
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int PAGE_NUM_W = AXI_ADDR_W - PAGE_W;
  localparam int MAX_WRITES = 32;
  localparam int OUTSTANDING_W = $clog2(MAX_WRITES + 1);
  localparam int B_PTR_W = $clog2(MAX_WRITES);
  localparam int HOLD_DEPTH = 2;
  localparam int HOLD_W = $clog2(HOLD_DEPTH + 1);
  localparam int LIMIT_INDEX_W = $clog2(NUM_LIMITERS);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    logic [7:0] len;
    logic [BANK_W-1:0] bank;
    logic [LOCAL_W-1:0] local_file;
    logic [DEVICE_ID_W-1:0] device;
  } aw_entry_t;

  typedef struct packed {
    logic strobe_ok;
    logic id_ok;
    logic [ID_W-1:0] identity;
  } w_entry_t;

  typedef struct packed {
    logic is_set;
    logic drop;
    logic throttled;
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    bank_req_t req;
  } txn_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } b_entry_t;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;

  aw_entry_t aw_in;
  aw_entry_t aw_hold_r[HOLD_DEPTH];
  logic [HOLD_W-1:0] aw_count_r;
  logic [7:0] aw_beat_r;
  aw_entry_t aw_cur;
  logic aw_cur_valid;
  logic aw_push;
  logic aw_pop;
  logic [HOLD_W-1:0] aw_slot;

  w_entry_t w_in;
  w_entry_t w_hold_r[HOLD_DEPTH];
  logic [HOLD_W-1:0] w_count_r;
  w_entry_t w_cur;
  logic w_cur_valid;
  logic w_push;
  logic w_pop;
  logic [HOLD_W-1:0] w_slot;

  logic fire;
  logic last_beat;
  logic complete;
  txn_t txn_new;

  logic main_valid_r;
  txn_t main_r;
  logic skid_valid_r;
  txn_t skid_r;
  logic skid_load;
  txn_t skid_in;
  logic skid_refill;
  logic spare_valid_r;
  txn_t spare_r;
  logic retire;
  logic main_free;
  logic check_valid_r;
  txn_t check_r;
  logic [NUM_LIMITERS-1:0] check_hit_r;
  logic [NUM_LIMITERS-1:0] limit_hit;
  logic [NUM_LIMITERS-1:0] throttled;
  logic open;
  logic would_set;
  logic refuse;
  logic room;
  logic arrive;
  txn_t txn_arriving;

  b_entry_t b_fifo_r[MAX_WRITES];
  logic [B_PTR_W-1:0] b_wr_ptr_r;
  logic [B_PTR_W-1:0] b_rd_ptr_r;
  logic [OUTSTANDING_W-1:0] b_count_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  logic rd_active_r;
  logic [AXI_ID_W-1:0] rd_id_r;
  logic [1:0] rd_resp_r;
  logic [7:0] rd_left_r;
  logic rd_error_pending_r;
  logic write_error;

  assign aw_hs = i_awvalid && o_awready;
  assign w_hs = i_wvalid && o_wready;
  assign b_hs = o_bvalid && i_bready;
  assign ar_hs = i_arvalid && o_arready;
  assign r_hs = o_rvalid && i_rready;

  // readies
  assign o_awready = i_enable && aw_count_r != HOLD_W'(HOLD_DEPTH)
      && outstanding_r != OUTSTANDING_W'(MAX_WRITES);
  assign o_wready = i_enable && w_count_r != HOLD_W'(HOLD_DEPTH);
  assign o_arready = i_enable && !rd_active_r && !rd_error_pending_r;

  // address decode
  always_comb begin
    logic [PAGE_NUM_W-1:0] page;
    logic [FILE_W-1:0] file;
    logic legal;

    page = i_awaddr[AXI_ADDR_W-1:PAGE_W];
    file = page[FILE_W-1:0];
    legal = i_awaddr[PAGE_W-1:0] == DB_SET && i_awlen == 8'd0 && i_awsize == AXI_SIZE_4B
        && (i_awburst == AXI_BURST_FIXED || i_awburst == AXI_BURST_INCR);

    aw_in.id = i_awid;
    aw_in.len = i_awlen;
    aw_in.bank = file_bank(file, BANK_BITS);
    aw_in.local_file = file_local(file, BANK_BITS);
    aw_in.device = i_awuser;
    if (page >= PAGE_NUM_W'(NUM_FILES)) aw_in.resp = AXI_RESP_DECERR;
    else if (!legal) aw_in.resp = AXI_RESP_SLVERR;
    else aw_in.resp = AXI_RESP_OKAY;
  end

  // data decode
  always_comb begin
    logic [31:0] value;
    value = i_wdata[31:0];
    w_in.strobe_ok = i_wstrb == 8'h0F;
    w_in.id_ok = value != 32'd0 && value < 32'(NUM_IDS);
    w_in.identity = value[ID_W-1:0];
  end

  // pairing of address and data, queue heads first
  assign aw_cur_valid = aw_count_r != '0 || aw_hs;
  assign aw_cur = aw_count_r != '0 ? aw_hold_r[0] : aw_in;
  assign w_cur_valid = w_count_r != '0 || w_hs;
  assign w_cur = w_count_r != '0 ? w_hold_r[0] : w_in;

  assign fire = aw_cur_valid && w_cur_valid && room;
  assign last_beat = aw_beat_r == aw_cur.len;
  assign complete = fire && last_beat;

  assign aw_pop = aw_count_r != '0 && complete;
  assign aw_push = aw_hs && !(aw_count_r == '0 && complete);
  assign w_pop = w_count_r != '0 && fire;
  assign w_push = w_hs && !(w_count_r == '0 && fire);

  always_comb begin
    logic [1:0] resp;
    resp = aw_cur.resp;
    if (resp == AXI_RESP_OKAY && !w_cur.strobe_ok) resp = AXI_RESP_SLVERR;

    txn_new.id = aw_cur.id;
    txn_new.resp = resp;
    txn_new.is_set = resp == AXI_RESP_OKAY && w_cur.id_ok;
    txn_new.drop = resp == AXI_RESP_OKAY && !w_cur.id_ok;
    txn_new.throttled = 1'b0;
    txn_new.req.bank = aw_cur.bank;
    txn_new.req.op.kind = OP_SET;
    txn_new.req.op.local_file = aw_cur.local_file;
    txn_new.req.op.word = w_cur.identity[BIT_W+:WORD_W];
    txn_new.req.op.data = DATA_W'(1) << w_cur.identity[BIT_W-1:0];
    txn_new.req.op.reg_sel = FREG_THRESHOLD;
    txn_new.req.op.tag = '0;
    txn_new.req.op.sets = SET_COUNT_W'(1);
    txn_new.req.op.from_reg = 1'b0;
  end

  // address and data holding queues
  assign aw_slot = aw_count_r - HOLD_W'(aw_pop);
  assign w_slot  = w_count_r - HOLD_W'(w_pop);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < HOLD_DEPTH; i++) begin
      if (aw_push && i == int'(aw_slot)) aw_hold_r[i] <= aw_in;
      else if (aw_pop && i < HOLD_DEPTH - 1) aw_hold_r[i] <= aw_hold_r[i+1];

      if (w_push && i == int'(w_slot)) w_hold_r[i] <= w_in;
      else if (w_pop && i < HOLD_DEPTH - 1) w_hold_r[i] <= w_hold_r[i+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      aw_beat_r  <= '0;
    end else begin
      aw_count_r <= aw_count_r + HOLD_W'(aw_push) - HOLD_W'(aw_pop);
      w_count_r  <= w_count_r + HOLD_W'(w_push) - HOLD_W'(w_pop);
      if (complete) aw_beat_r <= '0;
      else if (fire) aw_beat_r <= aw_beat_r + 8'd1;
    end
  end

  // check stage
  // A paired doorbell spends one cycle in a check stage, where its limiter
  // decides and, on the remote port, its file's enable refuses it, before it
  // reaches the push register. Neither would fit in the push register's
  // cycle, whose request runs on through the bank router into the bank
  // queues. A spare entry behind the skid entry gives a doorbell in the
  // stage a place whatever the router does, so the pairing waits on flops
  // alone and the router's ready stays off it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= complete;
  end

  // The device is matched in the pairing cycle, so a limiter write that
  // completes in that cycle applies to later doorbells only.
  always_ff @(posedge i_clk) begin
    if (complete) begin
      check_r <= txn_new;
      check_hit_r <= limit_hit;
    end
  end

  // rate limiter
  assign would_set = check_valid_r && check_r.is_set && open;

  bc_rate_limit #(
      .NUM_LIMITERS(NUM_LIMITERS)
  ) u_limit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_device         (aw_cur.device),
      .o_hit            (limit_hit),
      .i_check_valid    (would_set),
      .i_check_hit      (check_hit_r),
      .o_refuse         (refuse),
      .i_tick           (i_limit_tick),
      .i_fill           (i_limit_fill),
      .i_match_write    (i_limit_write.match_write),
      .i_cfg_write      (i_limit_write.cfg_write),
      .i_throttled_write(i_limit_write.throttled_write),
      .i_write_index    (i_limit_write.index[LIMIT_INDEX_W-1:0]),
      .i_write_value    (i_limit_write.value),
      .i_write_mask     (i_limit_write.mask),
      .i_write_enable   (i_limit_write.enable),
      .i_write_rate     (i_limit_write.rate),
      .i_write_burst    (i_limit_write.burst),
      .i_write_clear    (i_limit_write.clear[NUM_LIMITERS-1:0]),
      .i_read_index     (i_limit_read_index[LIMIT_INDEX_W-1:0]),
      .o_read_value     (o_limit_read.value),
      .o_read_mask      (o_limit_read.mask),
      .o_read_enable    (o_limit_read.enable),
      .o_read_rate      (o_limit_read.rate),
      .o_read_burst     (o_limit_read.burst),
      .o_read_tokens    (o_limit_read.tokens),
      .o_throttled      (throttled)
  );

  assign o_throttled = bc_pkg::NUM_LIMITERS'(throttled);

  // A closed file refuses a legal doorbell, whatever its identity. A limiter
  // with no token refuses a doorbell that would set, which then keeps its
  // place in the response order.
  always_comb begin
    txn_arriving = check_r;
    if ((!open && check_r.resp == AXI_RESP_OKAY) || refuse) begin
      txn_arriving.resp   = AXI_RESP_SLVERR;
      txn_arriving.is_set = 1'b0;
      txn_arriving.drop   = 1'b0;
    end
    txn_arriving.throttled = refuse;
  end

  assign arrive = check_valid_r;
  assign room = !skid_valid_r || (!spare_valid_r && !check_valid_r);

  // spare entry
  // The stage's entry moves up behind the youngest entry held, so with the
  // skid entry full and the push register staying it waits in the spare.
  assign skid_load = main_free ? skid_valid_r : arrive && !skid_valid_r;
  assign skid_in = spare_valid_r ? spare_r : txn_arriving;
  assign skid_refill = spare_valid_r || (skid_valid_r && arrive);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) spare_valid_r <= 1'b0;
    else if (main_free) spare_valid_r <= 1'b0;
    else if (arrive && skid_valid_r) spare_valid_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (arrive && skid_valid_r) spare_r <= txn_arriving;
  end

  // remote access check
  // The enable of the file is selected in the pairing cycle, from the enables
  // as they stand after that cycle's edge with a REMOTE_EN write of the same
  // cycle applied, and carried into the check stage. The check thus sees the
  // enables of its own cycle, and the limiter's take starts from a flop
  // rather than from the 512-way select.
  if (REMOTE) begin : g_remote
    localparam int PLACE_W = LOCAL_W + BANK_W;

    logic [ NUM_FILES-1:0] enable_r;
    logic [ NUM_FILES-1:0] enable_nxt;
    logic [2**PLACE_W-1:0] enable_by_place;
    logic                  open_nxt;
    logic                  open_r;

    always_comb begin
      enable_nxt = enable_r;
      for (int f = 0; f < NUM_FILES; f++) begin
        if (i_remote_en_write && f / APB_DATA_W == int'(i_remote_en_index)) begin
          enable_nxt[f] = i_remote_en_wdata[f%APB_DATA_W];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) enable_r <= '0;
      else enable_r <= enable_nxt;
    end

    // The enables are laid out by bank and local file, the fields that the
    // address entries carry, so the select needs no decode of its own.
    always_comb begin
      enable_by_place = '0;
      for (int f = 0; f < NUM_FILES; f++) begin
        enable_by_place[{
          file_local(FILE_W'(f), BANK_BITS), file_bank(FILE_W'(f), BANK_BITS)
        }] = enable_nxt[f];
      end
    end

    assign open_nxt = enable_by_place[{aw_cur.local_file, aw_cur.bank}];

    always_ff @(posedge i_clk) begin
      if (complete) open_r <= open_nxt;
    end

    assign open = open_r;
    assign o_remote_en = enable_r;

    // busy marks
    // A REMOTE_EN write marks every set that has passed the check by the end
    // of its cycle, the one in the check stage included. Sets checked later
    // stay unmarked, so remote traffic to open files cannot hold the status.
    logic main_mark_r;
    logic skid_mark_r;
    logic spare_mark_r;
    logic main_mark;
    logic skid_mark;
    logic spare_mark;
    logic arriving_mark;

    assign main_mark = main_valid_r && (main_mark_r || (i_remote_en_write && main_r.is_set));
    assign skid_mark = skid_valid_r && (skid_mark_r || (i_remote_en_write && skid_r.is_set));
    assign spare_mark = spare_valid_r && (spare_mark_r || (i_remote_en_write && spare_r.is_set));
    assign arriving_mark = arrive && i_remote_en_write && txn_arriving.is_set;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        main_mark_r  <= 1'b0;
        skid_mark_r  <= 1'b0;
        spare_mark_r <= 1'b0;
      end else if (main_free) begin
        main_mark_r  <= skid_valid_r ? skid_mark : arriving_mark;
        skid_mark_r  <= spare_valid_r ? spare_mark : skid_valid_r && arriving_mark;
        spare_mark_r <= 1'b0;
      end else begin
        main_mark_r  <= main_mark;
        skid_mark_r  <= skid_valid_r ? skid_mark : arriving_mark;
        spare_mark_r <= spare_valid_r ? spare_mark : skid_valid_r && arriving_mark;
      end
    end

    assign o_remote_busy = main_mark_r || skid_mark_r || spare_mark_r;
  end else begin : g_local
    assign open = 1'b1;
    assign o_remote_en = '0;
    assign o_remote_busy = 1'b0;

    logic unused_remote;
    assign unused_remote = ^{i_remote_en_index, i_remote_en_write, i_remote_en_wdata};
  end

  // push register with a skid entry
  assign retire = main_valid_r && (!main_r.is_set || i_req_ready);
  assign main_free = !main_valid_r || retire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (main_free) begin
      main_valid_r <= skid_valid_r || arrive;
      skid_valid_r <= skid_refill;
    end else if (arrive) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (main_free) main_r <= skid_valid_r ? skid_r : txn_arriving;
    if (skid_load) skid_r <= skid_in;
  end

  assign o_req_valid = main_valid_r && main_r.is_set;
  assign o_req = main_r.req;
  assign o_drop = main_valid_r && main_r.drop;
  assign write_error = main_valid_r && main_r.resp != AXI_RESP_OKAY && !main_r.throttled;
  assign o_throttle = main_valid_r && main_r.throttled;

  // write responses in address order
  always_ff @(posedge i_clk) begin
    if (retire) b_fifo_r[b_wr_ptr_r] <= '{id: main_r.id, resp: main_r.resp};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_wr_ptr_r <= '0;
      b_rd_ptr_r <= '0;
      b_count_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (retire) b_wr_ptr_r <= b_wr_ptr_r + 1'b1;
      if (b_hs) b_rd_ptr_r <= b_rd_ptr_r + 1'b1;
      b_count_r <= b_count_r + OUTSTANDING_W'(retire) - OUTSTANDING_W'(b_hs);
      outstanding_r <= outstanding_r + OUTSTANDING_W'(aw_hs) - OUTSTANDING_W'(b_hs);
    end
  end

  // response fields are forced while not valid, because the queue entries have no reset
  assign o_bvalid = b_count_r != '0;
  assign o_bid = b_fifo_r[b_rd_ptr_r].id;
  assign o_bresp = o_bvalid ? b_fifo_r[b_rd_ptr_r].resp : AXI_RESP_OKAY;

  // reads get error beats only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_error_pending_r <= 1'b0;
    end else begin
      if (ar_hs) rd_active_r <= 1'b1;
      else if (r_hs && rd_left_r == 8'd0) rd_active_r <= 1'b0;

      // the read's count pulse yields to a write error in the same cycle
      if (ar_hs) rd_error_pending_r <= 1'b1;
      else if (!write_error) rd_error_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      rd_id_r <= i_arid;
      rd_left_r <= i_arlen;
      rd_resp_r <= i_araddr[AXI_ADDR_W-1:PAGE_W] >= PAGE_NUM_W'(NUM_FILES) ?
          AXI_RESP_DECERR : AXI_RESP_SLVERR;
    end else if (r_hs) begin
      rd_left_r <= rd_left_r - 8'd1;
    end
  end

  assign o_rvalid = rd_active_r;
  assign o_rid = rd_id_r;
  assign o_rresp = rd_active_r ? rd_resp_r : AXI_RESP_OKAY;
  assign o_rdata = '0;
  assign o_rlast = rd_active_r && rd_left_r == 8'd0;

  assign o_error = write_error || rd_error_pending_r;
  assign o_busy = outstanding_r != '0 || w_count_r != '0 || rd_active_r || rd_error_pending_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_wlast, i_wdata[AXI_DATA_W-1:32], i_arsize, i_arburst,
                           i_araddr[PAGE_W-1:0]};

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

  assert property (outstanding_r <= OUTSTANDING_W'(MAX_WRITES) && b_count_r <= outstanding_r)
  else $error("write response count out of range");

  assert property (aw_count_r <= HOLD_W'(HOLD_DEPTH) && w_count_r <= HOLD_W'(HOLD_DEPTH))
  else $error("holding queue overflow");

  assert property (skid_valid_r |-> main_valid_r)
  else $error("skid entry without a main entry");

  assert property (!i_enable |-> !o_awready && !o_wready && !o_arready)
  else $error("ready asserted before enable");

  assert property (o_req_valid && !i_req_ready |=> o_req_valid && $stable(o_req))
  else $error("push request dropped or changed while waiting");

  assert property (o_bvalid && !i_bready |=> o_bvalid && $stable(o_bid) && $stable(o_bresp))
  else $error("write response dropped or changed while waiting");

  assert property (o_rvalid && !i_rready |=> o_rvalid && $stable({o_rid, o_rresp, o_rlast}))
  else $error("read beat dropped or changed while waiting");

  assert property (o_req_valid |-> $onehot(o_req.op.data) && o_req.op.kind == OP_SET)
  else $error("doorbell push is not a one-hot set");

  assert property (o_req_valid |-> int'(o_req.bank) < NUM_BANKS)
  else $error("doorbell push to a missing bank");

  // check stage and the entries behind the push register
  logic to_main;
  logic to_skid;
  logic to_spare;
  assign to_main  = check_valid_r && main_free && !skid_valid_r;
  assign to_skid  = check_valid_r && (main_free ? skid_valid_r : !skid_valid_r);
  assign to_spare = check_valid_r && !main_free && skid_valid_r;

  assert property (check_valid_r |-> !spare_valid_r)
  else $error("checked doorbell with no room behind the push register");

  assert property (spare_valid_r |-> skid_valid_r)
  else $error("spare entry without a skid entry");

  // a checked doorbell keeps its place in the response order
  assert property (to_main |=> main_valid_r && !skid_valid_r && main_r.id == $past(check_r.id))
  else $error("checked doorbell lost or passed on the way to the push register");

  assert property (to_skid |=> skid_valid_r && !spare_valid_r && skid_r.id == $past(check_r.id))
  else $error("checked doorbell lost or passed on the way to the skid entry");

  assert property (to_spare |=> spare_valid_r && spare_r.id == $past(check_r.id))
  else $error("checked doorbell lost or passed on the way to the spare entry");

  // refusals of the rate limiter
  assert property (refuse |-> would_set)
  else $error("limiter refused a doorbell that would not set");

  assert property (refuse && to_main |=> main_r.resp == AXI_RESP_SLVERR && main_r.throttled
                   && !main_r.drop && !o_req_valid)
  else $error("throttled doorbell not refused in the push register");

  assert property (refuse && to_skid |=> skid_r.resp == AXI_RESP_SLVERR && skid_r.throttled
                   && !skid_r.is_set && !skid_r.drop)
  else $error("throttled doorbell not refused in the skid entry");

  assert property (refuse && to_spare |=> spare_r.resp == AXI_RESP_SLVERR && spare_r.throttled
                   && !spare_r.is_set && !spare_r.drop)
  else $error("throttled doorbell not refused in the spare entry");

  assert property (main_valid_r && main_r.throttled |-> !main_r.is_set && !o_req_valid)
  else $error("throttled doorbell pushes a set");

  assert property (o_throttle |-> !write_error)
  else $error("throttled doorbell counted as an error");

  if (REMOTE) begin : g_check_rules
    logic closed;
    assign closed = check_valid_r && !open && check_r.resp == AXI_RESP_OKAY;

    assert property (closed && to_main |=> main_r.resp == AXI_RESP_SLVERR && !o_req_valid)
    else $error("legal doorbell to a closed file not refused");

    assert property (closed && to_skid |=> skid_r.resp == AXI_RESP_SLVERR && !skid_r.is_set)
    else $error("legal doorbell to a closed file not refused");

    assert property (closed && to_spare |=> spare_r.resp == AXI_RESP_SLVERR && !spare_r.is_set)
    else $error("legal doorbell to a closed file not refused");

    // busy marks
    assert property (g_remote.main_mark_r |-> main_valid_r && main_r.is_set)
    else $error("busy mark on a push register without a set");

    assert property (g_remote.skid_mark_r |-> skid_valid_r && skid_r.is_set
                     && (g_remote.main_mark_r || !main_r.is_set))
    else $error("busy mark on the skid entry behind an unmarked set or without a set");

    assert property (g_remote.spare_mark_r |-> spare_valid_r && spare_r.is_set
                     && (g_remote.skid_mark_r || !skid_r.is_set)
                     && (g_remote.main_mark_r || !main_r.is_set))
    else $error("busy mark on the spare entry behind an unmarked set or without a set");

    assert property (i_remote_en_write && o_req_valid && !i_req_ready |=> o_remote_busy)
    else $error("set held across a REMOTE_EN write not shown as busy");

    assert property (i_remote_en_write && (skid_valid_r && skid_r.is_set
                     || spare_valid_r && spare_r.is_set
                     || check_valid_r && txn_arriving.is_set) |=> o_remote_busy)
    else $error("set held across a REMOTE_EN write not shown as busy");

    assert property (!i_remote_en_write && !o_remote_busy |=> !o_remote_busy)
    else $error("REMOTE_BUSY raised without a REMOTE_EN write");

    assert property (o_remote_busy && !i_remote_en_write && i_req_ready
                     && !(skid_valid_r && g_remote.skid_mark_r)
                     && !(spare_valid_r && g_remote.spare_mark_r) |=> !o_remote_busy)
    else $error("REMOTE_BUSY held after its last marked set left");
  end
`endif

endmodule
