module bc_formal_doorbell
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 1,
    parameter int FILES_PER_CORE = 2,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    parameter bit REMOTE = 1'b0,
    parameter int NUM_LIMITERS = 2,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   AXI_ID_W-1:0] awid,
    input logic [ AXI_ADDR_W-1:0] awaddr,
    input logic [            7:0] awlen,
    input logic [            2:0] awsize,
    input logic [            1:0] awburst,
    input logic [DEVICE_ID_W-1:0] awuser,
    input logic                   awvalid,
    input logic [ AXI_DATA_W-1:0] wdata,
    input logic [ AXI_STRB_W-1:0] wstrb,
    input logic                   wlast,
    input logic                   wvalid,
    input logic                   bready,
    input logic [   AXI_ID_W-1:0] arid,
    input logic [ AXI_ADDR_W-1:0] araddr,
    input logic [            7:0] arlen,
    input logic [            2:0] arsize,
    input logic [            1:0] arburst,
    input logic                   arvalid,
    input logic                   rready,
    input logic                   enable,
    input logic                   req_ready,
    input logic                   pick_write,
    input logic                   pick_read,

    input logic [REMOTE_EN_INDEX_W-1:0] en_index,
    input logic                         en_write,
    input logic [       APB_DATA_W-1:0] en_wdata,

    input logic                         limit_tick,
    input logic                         limit_fill,
    input limit_write_t                 limit_write,
    input logic         [LIMITER_W-1:0] limit_read_index
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int PAGE_NUM_W = AXI_ADDR_W - PAGE_W;
  localparam int SLOTS = 4;
  localparam int SLOT_COUNT_W = 3;
  localparam int OWED_W = 7;
  localparam int BEATS_W = 10;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    logic [7:0] len;
    logic [BANK_W-1:0] bank;
    logic [LOCAL_W-1:0] local_file;
    logic [DEVICE_ID_W-1:0] device;
  } address_t;

  typedef struct packed {
    logic strobe_ok;
    logic id_ok;
    logic [ID_W-1:0] identity;
  } data_t;

  logic                                   awready;
  logic                                   wready;
  logic        [            AXI_ID_W-1:0] bid;
  logic        [                     1:0] bresp;
  logic                                   bvalid;
  logic                                   arready;
  logic        [            AXI_ID_W-1:0] rid;
  logic        [          AXI_DATA_W-1:0] rdata;
  logic        [                     1:0] rresp;
  logic                                   rlast;
  logic                                   rvalid;
  logic                                   req_valid;
  bank_req_t                              req;
  logic                                   drop;
  logic                                   error;
  logic                                   throttle;
  logic                                   busy;
  limit_read_t                            limit_read;
  logic        [bc_pkg::NUM_LIMITERS-1:0] throttled;
  logic        [           NUM_FILES-1:0] remote_en;
  logic                                   remote_busy;

  bc_doorbell_port #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .REMOTE        (REMOTE),
      .NUM_LIMITERS  (NUM_LIMITERS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_awid            (awid),
      .i_awaddr          (awaddr),
      .i_awlen           (awlen),
      .i_awsize          (awsize),
      .i_awburst         (awburst),
      .i_awuser          (awuser),
      .i_awvalid         (awvalid),
      .o_awready         (awready),
      .i_wdata           (wdata),
      .i_wstrb           (wstrb),
      .i_wlast           (wlast),
      .i_wvalid          (wvalid),
      .o_wready          (wready),
      .o_bid             (bid),
      .o_bresp           (bresp),
      .o_bvalid          (bvalid),
      .i_bready          (bready),
      .i_arid            (arid),
      .i_araddr          (araddr),
      .i_arlen           (arlen),
      .i_arsize          (arsize),
      .i_arburst         (arburst),
      .i_arvalid         (arvalid),
      .o_arready         (arready),
      .o_rid             (rid),
      .o_rdata           (rdata),
      .o_rresp           (rresp),
      .o_rlast           (rlast),
      .o_rvalid          (rvalid),
      .i_rready          (rready),
      .i_enable          (enable),
      .o_req_valid       (req_valid),
      .o_req             (req),
      .i_req_ready       (req_ready),
      .o_drop            (drop),
      .o_error           (error),
      .o_throttle        (throttle),
      .o_busy            (busy),
      .i_limit_tick      (limit_tick),
      .i_limit_fill      (limit_fill),
      .i_limit_write     (limit_write),
      .i_limit_read_index(limit_read_index),
      .o_limit_read      (limit_read),
      .o_throttled       (throttled),
      .i_remote_en_index (en_index),
      .i_remote_en_write (en_write),
      .i_remote_en_wdata (en_wdata),
      .o_remote_en       (remote_en),
      .o_remote_busy     (remote_busy)
  );

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  logic push_hs;

  assign aw_hs   = awvalid && awready;
  assign w_hs    = wvalid && wready;
  assign b_hs    = bvalid && bready;
  assign ar_hs   = arvalid && arready;
  assign r_hs    = rvalid && rready;
  assign push_hs = req_valid && req_ready;

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  always_comb begin
    assume (rst_n == started_r);
  end

  // masters hold a valid and its payload until it is taken
  bc_formal_axi_hold #(
      .WIDTH($bits({awid, awaddr, awlen, awsize, awburst, awuser}))
  ) u_aw_hold (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (awvalid),
      .i_ready  (awready),
      .i_payload({awid, awaddr, awlen, awsize, awburst, awuser})
  );

  bc_formal_axi_hold #(
      .WIDTH($bits({wdata, wstrb, wlast}))
  ) u_w_hold (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (wvalid),
      .i_ready  (wready),
      .i_payload({wdata, wstrb, wlast})
  );

  bc_formal_axi_hold #(
      .WIDTH($bits({arid, araddr, arlen, arsize, arburst}))
  ) u_ar_hold (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (arvalid),
      .i_ready  (arready),
      .i_payload({arid, araddr, arlen, arsize, arburst})
  );

  // expected decode of a write address
  address_t aw_new;
  data_t w_new;

  always_comb begin
    logic [PAGE_NUM_W-1:0] page;
    logic [FILE_W-1:0] file;
    page = awaddr[AXI_ADDR_W-1:PAGE_W];
    file = page[FILE_W-1:0];
    aw_new.id = awid;
    aw_new.len = awlen;
    aw_new.bank = '0;
    for (int i = 0; i < FILE_W; i++) begin
      aw_new.bank[i%BANK_BITS] ^= file[i];
    end
    aw_new.local_file = LOCAL_W'(file >> BANK_BITS);
    aw_new.device = awuser;
    if (32'(page) >= NUM_FILES) aw_new.resp = AXI_RESP_DECERR;
    else if (awaddr[PAGE_W-1:0] != '0 || awlen != '0 || awsize != AXI_SIZE_4B
             || awburst == AXI_BURST_WRAP || awburst == 2'b11)
      aw_new.resp = AXI_RESP_SLVERR;
    else aw_new.resp = AXI_RESP_OKAY;
    w_new.strobe_ok = wstrb == 8'h0F;
    w_new.id_ok = wdata[31:0] != '0 && wdata[31:0] < 32'(NUM_IDS);
    w_new.identity = wdata[ID_W-1:0];
  end

  // pairing of addresses with their data beats
  // Every beat that can be paired is paired in its cycle, so at most one of
  // the two queues holds entries. A burst address can take several waiting
  // beats at once.
  address_t aw_queue_r[SLOTS];
  data_t w_queue_r[SLOTS];
  logic [SLOT_COUNT_W-1:0] aw_count_r;
  logic [SLOT_COUNT_W-1:0] w_count_r;
  logic [7:0] beat_r;
  address_t aw_list[SLOTS+1];
  data_t w_list[SLOTS+1];
  int aw_total;
  int w_total;
  int aw_used;
  int w_used;
  logic [7:0] beat_nxt;
  logic decode;
  address_t aw_head;
  data_t w_head;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      aw_list[i] = aw_queue_r[i];
      w_list[i]  = w_queue_r[i];
    end
    aw_list[SLOTS] = aw_new;
    w_list[SLOTS] = w_new;
    aw_total = int'(aw_count_r);
    w_total = int'(w_count_r);
    if (aw_hs) begin
      aw_list[aw_total] = aw_new;
      aw_total++;
    end
    if (w_hs) begin
      w_list[w_total] = w_new;
      w_total++;
    end

    aw_used  = 0;
    w_used   = 0;
    beat_nxt = beat_r;
    decode   = 1'b0;
    aw_head  = aw_list[0];
    w_head   = w_list[0];
    for (int step = 0; step < 3; step++) begin
      if (aw_used < aw_total && w_used < w_total) begin
        if (beat_nxt == aw_list[aw_used].len) begin
          decode  = 1'b1;
          aw_head = aw_list[aw_used];
          w_head  = w_list[w_used];
          aw_used++;
          beat_nxt = '0;
        end else begin
          beat_nxt = beat_nxt + 1'b1;
        end
        w_used++;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (i + aw_used < SLOTS + 1) aw_queue_r[i] <= aw_list[i+aw_used];
      if (i + w_used < SLOTS + 1) w_queue_r[i] <= w_list[i+w_used];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      beat_r     <= '0;
    end else begin
      aw_count_r <= SLOT_COUNT_W'(aw_total - aw_used);
      w_count_r  <= SLOT_COUNT_W'(w_total - w_used);
      beat_r     <= beat_nxt;
    end
  end

  // outcome of a completed write
  logic [1:0] decode_resp;
  logic decode_set;

  always_comb begin
    decode_resp = aw_head.resp;
    if (decode_resp == AXI_RESP_OKAY && !w_head.strobe_ok) decode_resp = AXI_RESP_SLVERR;
    decode_set = decode_resp == AXI_RESP_OKAY && w_head.id_ok;
  end

  // remote enables, the access check and the rate limiter
  // The port pairs a doorbell when its own queues let it, which can be after
  // the pairing above, and checks it in the next cycle in its check stage.
  // The outcome is taken from the enables of that cycle. The limiter's
  // refusal is taken as it comes, because the configuration that decides it
  // is driven freely, and is held to doorbells that would set.
  logic [NUM_FILES-1:0] en_r;
  logic paired_r;
  logic [OWED_W-1:0] unpaired_r;
  logic [1:0] fresh_resp;
  logic fresh_set;
  bank_req_t fresh_req;
  logic [FILE_W-1:0] fresh_file;
  logic fresh_closed;
  logic fresh_throttled;
  logic refused_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_r <= '0;
      paired_r <= 1'b0;
      unpaired_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FILES; f++) begin
        if (en_write && f / APB_DATA_W == int'(en_index)) en_r[f] <= en_wdata[f%APB_DATA_W];
      end
      paired_r   <= dut.complete;
      unpaired_r <= unpaired_r + OWED_W'(decode) - OWED_W'(dut.complete);
    end
  end

  assign fresh_resp = dut.check_r.resp;
  assign fresh_set = dut.check_r.is_set;
  assign fresh_req = dut.check_r.req;
  assign fresh_file = file_of(fresh_req.bank, fresh_req.op.local_file, BANK_BITS);
  assign fresh_closed = REMOTE && paired_r && fresh_resp == AXI_RESP_OKAY && !en_r[fresh_file];
  assign fresh_throttled = paired_r && fresh_set && !fresh_closed && dut.refuse;
  assign refused_set = (fresh_closed || fresh_throttled) && fresh_set;

  // sets and responses owed
  logic [OWED_W-1:0] sets_owed_r;
  logic [OWED_W-1:0] sets_owed;
  logic [OWED_W-1:0] open_r;

  assign sets_owed = sets_owed_r - OWED_W'(refused_set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sets_owed_r <= '0;
      open_r      <= '0;
    end else begin
      sets_owed_r <= sets_owed + OWED_W'(decode && decode_set) - OWED_W'(push_hs);
      open_r      <= open_r + OWED_W'(decode) - OWED_W'(b_hs);
    end
  end

  // throttle pulses owed
  logic [OWED_W-1:0] throttles_owed_r;

  always_ff @(posedge clk) begin
    if (!rst_n) throttles_owed_r <= '0;
    else throttles_owed_r <= throttles_owed_r + OWED_W'(fresh_throttled) - OWED_W'(throttle);
  end

  // sets counted in REMOTE_BUSY
  // Sets reach the router in the order of their checks, so the sets checked
  // by the last REMOTE_EN write are always the oldest ones held.
  logic passed_set;
  logic [OWED_W-1:0] checked_r;
  logic [OWED_W-1:0] counted_r;

  logic main_mark;
  logic skid_mark;
  logic spare_mark;

  assign passed_set = REMOTE && paired_r && fresh_set && !fresh_closed && !fresh_throttled;

  logic check_open;

  if (REMOTE) begin : g_marks
    assign check_open = dut.g_remote.open_r;
    assign main_mark  = dut.g_remote.main_mark_r;
    assign skid_mark  = dut.g_remote.skid_mark_r;
    assign spare_mark = dut.g_remote.spare_mark_r;
  end else begin : g_no_marks
    assign check_open = 1'b1;
    assign main_mark  = 1'b0;
    assign skid_mark  = 1'b0;
    assign spare_mark = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_r <= '0;
      counted_r <= '0;
    end else begin
      checked_r <= checked_r + OWED_W'(passed_set) - OWED_W'(push_hs);
      if (en_write) counted_r <= checked_r + OWED_W'(passed_set) - OWED_W'(push_hs);
      else counted_r <= counted_r - OWED_W'(push_hs && counted_r != '0);
    end
  end

  // one watched write, picked as it completes
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_ON,
    WATCH_DONE
  } watch_e;

  typedef enum logic [1:0] {
    PAIR_WAIT,
    PAIR_CHECK,
    PAIR_DONE
  } pair_e;

  watch_e write_watch_r;
  pair_e write_pair_r;
  logic [OWED_W-1:0] pairs_ahead_r;
  logic [FILE_W-1:0] write_file;
  logic write_closed;
  logic write_throttled;
  logic write_throttled_r;
  logic [1:0] write_resp;
  logic write_set;
  logic [OWED_W-1:0] sets_ahead;
  logic [AXI_ID_W-1:0] write_id_r;
  logic [1:0] write_resp_r;
  logic write_set_r;
  logic [BANK_W-1:0] write_bank_r;
  logic [LOCAL_W-1:0] write_local_r;
  logic [ID_W-1:0] write_identity_r;
  logic [OWED_W-1:0] sets_ahead_r;
  logic [OWED_W-1:0] responses_ahead_r;
  logic write_pushed_r;
  logic write_turn;
  logic write_response;

  // the watched write's outcome and the sets ahead of it, after this cycle's check
  assign write_file = file_of(write_bank_r, write_local_r, BANK_BITS);
  assign write_closed = REMOTE && write_watch_r == WATCH_ON && write_pair_r == PAIR_CHECK
      && write_resp_r == AXI_RESP_OKAY && !en_r[write_file];
  assign write_throttled = write_watch_r == WATCH_ON && write_pair_r == PAIR_CHECK
      && write_set_r && !write_closed && dut.refuse;
  assign write_resp = write_closed || write_throttled ? AXI_RESP_SLVERR : write_resp_r;
  assign write_set = write_set_r && !write_closed && !write_throttled;
  assign sets_ahead = sets_ahead_r - OWED_W'(refused_set && write_pair_r == PAIR_WAIT);

  assign write_turn = write_watch_r == WATCH_ON && sets_ahead == '0 && write_set && !write_pushed_r;
  assign write_response = write_watch_r == WATCH_ON && responses_ahead_r == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_watch_r  <= WATCH_IDLE;
      write_pushed_r <= 1'b0;
    end else if (write_watch_r == WATCH_IDLE) begin
      if (decode && pick_write) begin
        write_watch_r     <= WATCH_ON;
        write_id_r        <= aw_head.id;
        write_resp_r      <= decode_resp;
        write_set_r       <= decode_set;
        write_bank_r      <= aw_head.bank;
        write_local_r     <= aw_head.local_file;
        write_throttled_r <= 1'b0;
        write_identity_r  <= w_head.identity;
        write_pushed_r    <= 1'b0;
        sets_ahead_r      <= sets_owed - OWED_W'(push_hs);
        responses_ahead_r <= open_r - OWED_W'(b_hs);
        if (dut.complete && unpaired_r == '0) begin
          write_pair_r <= PAIR_CHECK;
        end else begin
          write_pair_r  <= PAIR_WAIT;
          pairs_ahead_r <= unpaired_r - OWED_W'(dut.complete);
        end
      end
    end else if (write_watch_r == WATCH_ON) begin
      sets_ahead_r <= sets_ahead - OWED_W'(push_hs && sets_ahead != '0);
      write_resp_r <= write_resp;
      write_set_r  <= write_set;
      if (write_throttled) write_throttled_r <= 1'b1;
      if (write_pair_r == PAIR_CHECK) write_pair_r <= PAIR_DONE;
      if (write_pair_r == PAIR_WAIT && dut.complete) begin
        if (pairs_ahead_r == '0) write_pair_r <= PAIR_CHECK;
        else pairs_ahead_r <= pairs_ahead_r - 1'b1;
      end
      if (push_hs && write_turn) write_pushed_r <= 1'b1;
      if (b_hs && responses_ahead_r != '0) responses_ahead_r <= responses_ahead_r - 1'b1;
      if (b_hs && write_response) write_watch_r <= WATCH_DONE;
    end
  end

  // read beats owed, and one watched read
  logic [BEATS_W-1:0] beats_owed_r;
  watch_e read_watch_r;
  logic [AXI_ID_W-1:0] read_id_r;
  logic [1:0] read_resp_r;
  logic [7:0] read_len_r;
  logic [7:0] read_beat_r;
  logic [BEATS_W-1:0] beats_ahead_r;
  logic read_turn;

  assign read_turn = read_watch_r == WATCH_ON && beats_ahead_r == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed_r <= '0;
      read_watch_r <= WATCH_IDLE;
      read_beat_r  <= '0;
    end else begin
      beats_owed_r <= beats_owed_r + (ar_hs ? BEATS_W'(arlen) + 1'b1 : '0) - BEATS_W'(r_hs);
      if (read_watch_r == WATCH_IDLE) begin
        if (ar_hs && pick_read) begin
          read_watch_r <= WATCH_ON;
          read_id_r <= arid;
          read_resp_r   <= 32'(araddr[AXI_ADDR_W-1:PAGE_W]) >= NUM_FILES ?
              AXI_RESP_DECERR : AXI_RESP_SLVERR;
          read_len_r <= arlen;
          read_beat_r <= '0;
          beats_ahead_r <= beats_owed_r - BEATS_W'(r_hs);
        end
      end else if (read_watch_r == WATCH_ON && r_hs) begin
        if (!read_turn) beats_ahead_r <= beats_ahead_r - 1'b1;
        else if (read_beat_r == read_len_r) read_watch_r <= WATCH_DONE;
        else read_beat_r <= read_beat_r + 1'b1;
      end
    end
  end

  // Induction lemmas of the write path. While its push register and the
  // entries behind it are full the port leaves pairs in its holding queues
  // that the shadow has already taken, so the shadow queues equal what is
  // left of the holding queues after the same pairing.
`ifndef PROOF_READ
  typedef struct packed {
    logic is_set;
    logic throttled;
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    logic [BANK_W-1:0] bank;
    logic [LOCAL_W-1:0] local_file;
    logic [WORD_W-1:0] word;
    logic [DATA_W-1:0] data;
  } entry_t;

  localparam int TAIL = 5;

  int held_aw;
  int held_w;
  logic [7:0] held_beat;
  entry_t tail[TAIL];
  int tail_count;

  function automatic entry_t entry_of(input logic [AXI_ID_W-1:0] id, input logic [1:0] resp,
                                      input logic is_set, input logic throttled,
                                      input bank_req_t req);
    entry_t entry;
    entry.is_set = is_set;
    entry.throttled = throttled;
    entry.id = id;
    entry.resp = resp;
    entry.bank = req.bank;
    entry.local_file = req.op.local_file;
    entry.word = req.op.word;
    entry.data = req.op.data;
    return entry;
  endfunction

  always_comb begin
    held_aw = 0;
    held_w = 0;
    held_beat = dut.aw_beat_r;
    tail_count = 0;
    for (int k = 0; k < TAIL; k++) tail[k] = '0;
    if (dut.main_valid_r) begin
      tail[tail_count] = entry_of(dut.main_r.id, dut.main_r.resp, dut.main_r.is_set,
                                  dut.main_r.throttled, dut.main_r.req);
      tail_count++;
    end
    if (dut.skid_valid_r) begin
      tail[tail_count] = entry_of(dut.skid_r.id, dut.skid_r.resp, dut.skid_r.is_set,
                                  dut.skid_r.throttled, dut.skid_r.req);
      tail_count++;
    end
    if (dut.spare_valid_r) begin
      tail[tail_count] = entry_of(dut.spare_r.id, dut.spare_r.resp, dut.spare_r.is_set,
                                  dut.spare_r.throttled, dut.spare_r.req);
      tail_count++;
    end
    if (dut.check_valid_r) begin
      tail[tail_count] = entry_of(
        dut.txn_arriving.id,
        dut.txn_arriving.resp,
        dut.txn_arriving.is_set,
        dut.txn_arriving.throttled,
        dut.txn_arriving.req
      );
      tail_count++;
    end
    for (int step = 0; step < 2; step++) begin
      if (held_aw < int'(dut.aw_count_r) && held_w < int'(dut.w_count_r)) begin
        if (held_beat == dut.aw_hold_r[held_aw].len) begin
          tail[tail_count].resp = dut.aw_hold_r[held_aw].resp;
          if (tail[tail_count].resp == AXI_RESP_OKAY && !dut.w_hold_r[held_w].strobe_ok)
            tail[tail_count].resp = AXI_RESP_SLVERR;
          tail[tail_count].is_set = tail[tail_count].resp == AXI_RESP_OKAY
              && dut.w_hold_r[held_w].id_ok;
          tail[tail_count].throttled = 1'b0;
          tail[tail_count].id = dut.aw_hold_r[held_aw].id;
          tail[tail_count].bank = dut.aw_hold_r[held_aw].bank;
          tail[tail_count].local_file = dut.aw_hold_r[held_aw].local_file;
          tail[tail_count].word = dut.w_hold_r[held_w].identity[BIT_W+:WORD_W];
          tail[tail_count].data = DATA_W'(1) << dut.w_hold_r[held_w].identity[BIT_W-1:0];
          tail_count++;
          held_aw++;
          held_beat = '0;
        end else begin
          held_beat = held_beat + 1'b1;
        end
        held_w++;
      end
    end
  end

  always_comb begin
    int sets_before;
    int throttled_before;
    int position;
    if (rst_n) begin
      assert (!dut.skid_valid_r || dut.main_valid_r);
      assert (!dut.spare_valid_r || dut.skid_valid_r);
      assert (dut.aw_count_r <= 2 && dut.w_count_r <= 2);
      assert (dut.aw_count_r != '0 || dut.aw_beat_r == '0);
      assert (dut.aw_count_r == '0 || dut.aw_beat_r <= dut.aw_hold_r[0].len);
      assert (dut.b_count_r <= 32 && dut.outstanding_r <= 32);
      assert (dut.b_rd_ptr_r + dut.b_count_r[4:0] == dut.b_wr_ptr_r);
      assert (32'(dut.outstanding_r) == 32'(dut.b_count_r) + 32'(dut.main_valid_r)
              + 32'(dut.skid_valid_r) + 32'(dut.spare_valid_r) + 32'(dut.check_valid_r)
              + 32'(dut.aw_count_r));
      if (dut.main_valid_r && dut.main_r.is_set)
        assert (dut.main_r.req.op.kind == OP_SET && dut.main_r.req.op.sets == SET_COUNT_W'(1));
      if (dut.skid_valid_r && dut.skid_r.is_set)
        assert (dut.skid_r.req.op.kind == OP_SET && dut.skid_r.req.op.sets == SET_COUNT_W'(1));
      if (dut.spare_valid_r && dut.spare_r.is_set)
        assert (dut.spare_r.req.op.kind == OP_SET && dut.spare_r.req.op.sets == SET_COUNT_W'(1));

      assert (int'(aw_count_r) == int'(dut.aw_count_r) - held_aw);
      assert (int'(w_count_r) == int'(dut.w_count_r) - held_w);
      assert (beat_r == held_beat);
      for (int k = 0; k < 2; k++) begin
        if (k < int'(aw_count_r)) assert (aw_queue_r[k] == dut.aw_hold_r[held_aw+k]);
        if (k < int'(w_count_r)) assert (w_queue_r[k] == dut.w_hold_r[held_w+k]);
      end

      sets_before = 0;
      for (int k = 0; k < TAIL; k++) begin
        if (k < tail_count && tail[k].is_set) sets_before++;
      end
      assert (32'(open_r) == 32'(dut.b_count_r) + tail_count);
      assert (int'(sets_owed) == sets_before);

      throttled_before = 0;
      for (int k = 0; k < TAIL; k++) begin
        if (k < tail_count && tail[k].throttled) begin
          throttled_before++;
          assert (!tail[k].is_set && tail[k].resp == AXI_RESP_SLVERR);
        end
      end
      assert (int'(throttles_owed_r) + int'(fresh_throttled) == throttled_before);
      if (write_watch_r == WATCH_ON && write_throttled_r)
        assert (!write_set && write_resp == AXI_RESP_SLVERR);

      if (write_watch_r == WATCH_ON) begin
        position = int'(responses_ahead_r) - int'(dut.b_count_r);
        if (position < 0) begin
          assert (dut.b_fifo_r[dut.b_rd_ptr_r+responses_ahead_r[4:0]] == {write_id_r, write_resp});
          assert (write_pushed_r == write_set && sets_ahead == '0);
        end else begin
          assert (position < tail_count);
          assert (tail[position].id == write_id_r && tail[position].resp == write_resp
                  && tail[position].is_set == write_set && !write_pushed_r);
          assert (tail[position].throttled == (write_throttled_r || write_throttled));
          if (write_set_r || (REMOTE && write_resp_r == AXI_RESP_OKAY))
            assert (tail[position].bank == write_bank_r
                    && tail[position].local_file == write_local_r
                    && tail[position].word == write_identity_r[BIT_W+:WORD_W]
                    && tail[position].data == DATA_W'(1) << write_identity_r[BIT_W-1:0]);
          sets_before = 0;
          for (int k = 0; k < TAIL; k++) begin
            if (k < position && tail[k].is_set) sets_before++;
          end
          assert (int'(sets_ahead) == sets_before);
        end
      end

      // pairing and checks of the port against the shadow
      assert (paired_r == dut.check_valid_r);
      assert (!dut.check_valid_r || !dut.spare_valid_r);
      assert (int'(unpaired_r) == tail_count - int'(dut.main_valid_r) - int'(dut.skid_valid_r)
              - int'(dut.spare_valid_r) - int'(dut.check_valid_r));
      if (write_watch_r == WATCH_ON) begin
        position = int'(responses_ahead_r) - int'(dut.b_count_r);
        if (write_pair_r == PAIR_WAIT) begin
          assert (position == int'(dut.main_valid_r) + int'(dut.skid_valid_r)
                  + int'(dut.spare_valid_r) + int'(dut.check_valid_r) + int'(pairs_ahead_r));
          assert (!write_throttled_r);
        end else if (write_pair_r == PAIR_CHECK) begin
          assert (paired_r && position == int'(dut.main_valid_r) + int'(dut.skid_valid_r)
                  + int'(dut.spare_valid_r));
          assert (!write_throttled_r);
        end else begin
          assert (position < int'(dut.main_valid_r) + int'(dut.skid_valid_r)
                  + int'(dut.spare_valid_r));
        end
      end

      if (REMOTE) begin
        assert (remote_en == en_r);
        if (dut.check_valid_r && dut.check_r.resp == AXI_RESP_OKAY)
          assert (int'(dut.check_r.req.bank) < NUM_BANKS
                  && int'(dut.check_r.req.op.local_file) < NUM_FILES / NUM_BANKS
                  && check_open == en_r[fresh_file]);
        for (int k = 0; k < 2; k++) begin
          if (k < int'(dut.aw_count_r) && dut.aw_hold_r[k].resp == AXI_RESP_OKAY)
            assert (int'(dut.aw_hold_r[k].bank) < NUM_BANKS
                    && int'(dut.aw_hold_r[k].local_file) < NUM_FILES / NUM_BANKS);
        end
        assert (int'(checked_r) == int'(dut.main_valid_r && dut.main_r.is_set)
                + int'(dut.skid_valid_r && dut.skid_r.is_set)
                + int'(dut.spare_valid_r && dut.spare_r.is_set));
        assert (int'(counted_r) == int'(main_mark) + int'(skid_mark) + int'(spare_mark));
        assert (counted_r <= checked_r);
        if (main_mark) assert (dut.main_valid_r && dut.main_r.is_set);
        if (skid_mark)
          assert (dut.skid_valid_r && dut.skid_r.is_set && (main_mark || !dut.main_r.is_set));
        if (spare_mark)
          assert (dut.spare_valid_r && dut.spare_r.is_set && (skid_mark || !dut.skid_r.is_set)
                  && (main_mark || !dut.main_r.is_set));
      end
    end
  end
`endif

  // properties
  always_comb begin
    if (rst_n) begin
`ifndef PROOF_READ
      assert (aw_total - aw_used <= SLOTS && w_total - w_used <= SLOTS);
`endif

`ifdef PROOF_SET
      if (push_hs) assert (sets_owed != '0);
      if (push_hs && write_turn)
        assert (req.bank == write_bank_r && req.op.kind == OP_SET
                && req.op.local_file == write_local_r
                && req.op.word == write_identity_r[ID_W-1:BIT_W]
                && req.op.data == DATA_W'(1) << write_identity_r[BIT_W-1:0]
                && req.op.sets == SET_COUNT_W'(1));
`endif

`ifdef PROOF_RESPONSE
      if (bvalid) assert (open_r != '0);
      if (bvalid && write_response) assert (bid == write_id_r && bresp == write_resp);

      // a throttled doorbell is counted as such when it retires, and never as an error
      if (throttle) assert (throttles_owed_r != '0 && !dut.write_error);
      if (write_watch_r == WATCH_ON && responses_ahead_r == dut.b_count_r && dut.main_valid_r)
        assert (throttle == write_throttled_r);
`endif

`ifdef PROOF_AFTER_SET
      if (bvalid && write_response) assert (!write_set || write_pushed_r);
`endif

`ifdef PROOF_REMOTE_BUSY
      // busy exactly while a set checked by the last REMOTE_EN write waits
      assert (remote_busy == (counted_r != '0));
`endif

`ifdef PROOF_READ
      if (rvalid) assert (beats_owed_r != '0);
      if (rvalid && read_turn)
        assert (rid == read_id_r && rresp == read_resp_r && rdata == '0
                && rlast == (read_beat_r == read_len_r));

      // the port serves one read at a time
      assert (beats_owed_r == (dut.rd_active_r ? BEATS_W'(dut.rd_left_r) + 1'b1 : '0));
      if (read_watch_r == WATCH_ON)
        assert (beats_ahead_r == '0 && dut.rd_active_r && dut.rd_id_r == read_id_r
                && dut.rd_resp_r == read_resp_r && dut.rd_left_r == read_len_r - read_beat_r);
`endif
    end
  end

  logic unused;
  assign unused = ^{drop, error, busy, remote_busy, limit_read, throttled};

endmodule
