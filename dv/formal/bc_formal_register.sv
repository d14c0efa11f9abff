module bc_formal_register
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 1,
    parameter int FILES_PER_CORE = 2,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int WORDS_PER_FILE = NUM_IDS / WORD_BITS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  rready,
    input logic                  enable,
    input logic                  hold,
    input logic [    FILE_W-1:0] slot_file [NUM_FILES],
    input logic [    FILE_W-1:0] stray_file,
    input logic                  req_ready,
    input logic                  resp_valid[NUM_BANKS],
    input bank_resp_t            resp      [NUM_BANKS],
    input logic                  pick_read,
    input logic [           7:0] pick_beat
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int PAGE_NUM_W = AXI_ADDR_W - PAGE_W;
  localparam int TAGS = 1 << TAG_W;
  localparam int OWED_W = 12;

  logic                  awready;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  drained;
  logic [    SLOT_W-1:0] lookup_slot;
  logic [    FILE_W-1:0] lookup_file;
  logic                  req_valid;
  bank_req_t             req;
  logic                  complete_valid;
  logic [    FILE_W-1:0] complete_file;
  logic [      ID_W-1:0] complete_id;
  logic                  error;
  logic                  busy;

  bc_reg_port #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_hold          (hold),
      .o_drained       (drained),
      .i_awid          (awid),
      .i_awaddr        (awaddr),
      .i_awlen         (awlen),
      .i_awsize        (awsize),
      .i_awburst       (awburst),
      .i_awvalid       (awvalid),
      .o_awready       (awready),
      .i_wdata         (wdata),
      .i_wstrb         (wstrb),
      .i_wlast         (wlast),
      .i_wvalid        (wvalid),
      .o_wready        (wready),
      .o_bid           (bid),
      .o_bresp         (bresp),
      .o_bvalid        (bvalid),
      .i_bready        (bready),
      .i_arid          (arid),
      .i_araddr        (araddr),
      .i_arlen         (arlen),
      .i_arsize        (arsize),
      .i_arburst       (arburst),
      .i_arvalid       (arvalid),
      .o_arready       (arready),
      .o_rid           (rid),
      .o_rdata         (rdata),
      .o_rresp         (rresp),
      .o_rlast         (rlast),
      .o_rvalid        (rvalid),
      .i_rready        (rready),
      .o_lookup_slot   (lookup_slot),
      .i_lookup_file   (lookup_file),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_resp_valid    (resp_valid),
      .i_resp          (resp),
      .o_complete_valid(complete_valid),
      .o_complete_file (complete_file),
      .o_complete_id   (complete_id),
      .o_error         (error),
      .o_busy          (busy)
  );

  logic ar_hs;
  logic r_hs;
  logic push_hs;
  logic read_push;

  assign ar_hs = arvalid && arready;
  assign r_hs = rvalid && rready;
  assign push_hs = req_valid && req_ready;
  assign read_push = push_hs && req.op.kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND,
      OP_CLAIM, OP_TOP, OP_REG_READ};

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  always_comb begin
    assume (rst_n == started_r);
  end

  // masters hold a valid and its payload until it is taken
  bc_formal_axi_hold #(
      .WIDTH($bits({awid, awaddr, awlen, awsize, awburst}))
  ) u_aw_hold (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (awvalid),
      .i_ready  (awready),
      .i_payload({awid, awaddr, awlen, awsize, awburst})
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

  // the slot table moves only while the port is held and drained
  logic [FILE_W-1:0] slot_file_r[NUM_FILES];
  logic map_open_r;

  always_ff @(posedge clk) begin
    map_open_r  <= !rst_n || (hold && drained);
    slot_file_r <= slot_file;
  end

  always_comb begin
    for (int s = 0; s < NUM_FILES; s++) begin
      assume (32'(slot_file[s]) < NUM_FILES);
      if (!map_open_r) assume (slot_file[s] == slot_file_r[s]);
    end
    lookup_file = stray_file;
    for (int s = 0; s < NUM_FILES; s++) begin
      if (lookup_slot == SLOT_W'(s)) lookup_file = slot_file[s];
    end
  end

  // a bank reply answers an open read of its own bank in a later cycle
  logic [TAGS-1:0] tag_open_r;
  logic [BANK_W-1:0] tag_bank_r[TAGS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (resp_valid[b] && resp[b].tag == TAG_W'(t)) tag_open_r[t] <= 1'b0;
        end
        if (read_push && req.op.tag == TAG_W'(t)) begin
          tag_open_r[t] <= 1'b1;
          tag_bank_r[t] <= req.bank;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rst_n && resp_valid[b])
        assume (tag_open_r[resp[b].tag] && tag_bank_r[resp[b].tag] == BANK_W'(b));
    end
  end

  // expected decode of a read address
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } request_t;

  typedef struct packed {
    logic legal;
    logic [1:0] resp;
    op_kind_e kind;
    file_reg_e reg_sel;
    logic wide;
    logic [WORD_W-1:0] word;
    logic [BANK_W-1:0] bank;
    logic [LOCAL_W-1:0] local_file;
  } decoded_t;

  logic [NUM_FILES-1:0][FILE_W-1:0] slot_map;

  always_comb begin
    for (int s = 0; s < NUM_FILES; s++) slot_map[s] = slot_file[s];
  end

  function automatic decoded_t decode_read(input request_t request,
                                           input logic [NUM_FILES-1:0][FILE_W-1:0] map);
    decoded_t decoded;
    logic [PAGE_NUM_W-1:0] page;
    logic [PAGE_W-1:0] offset;
    logic [FILE_W-1:0] file;
    logic burst_ok;
    page = request.addr[AXI_ADDR_W-1:PAGE_W];
    offset = request.addr[PAGE_W-1:0];
    burst_ok = request.burst == AXI_BURST_INCR
        || (request.burst == AXI_BURST_FIXED && request.len == '0);
    decoded.kind = OP_CLAIM;
    decoded.reg_sel = FREG_THRESHOLD;
    decoded.wide = 1'b0;
    decoded.word = '0;
    decoded.legal = 1'b0;
    if (offset < 12'h100) begin
      decoded.legal = request.size == AXI_SIZE_4B && request.len == '0 && burst_ok;
      case (offset)
        12'h000: decoded.kind = OP_CLAIM;
        12'h008: decoded.kind = OP_TOP;
        12'h010: decoded.kind = OP_REG_READ;
        12'h018: begin
          decoded.kind = OP_REG_READ;
          decoded.reg_sel = FREG_DELIVER;
        end
        default: decoded.legal = 1'b0;
      endcase
    end else begin
      decoded.wide = 1'b1;
      decoded.word = offset[6:3];
      decoded.legal = request.size == AXI_SIZE_8B && burst_ok && offset[2:0] == '0
          && 32'(offset[6:3]) + 32'(request.len) < WORDS_PER_FILE;
      if (offset < 12'h180) decoded.kind = OP_READ_PEND;
      else if (offset < 12'h200) decoded.kind = OP_READ_EN;
      else if (offset < 12'h280) decoded.kind = OP_TAKE_PEND;
      else decoded.legal = 1'b0;
    end
    if (32'(page) >= NUM_FILES) begin
      decoded.legal = 1'b0;
      decoded.resp  = AXI_RESP_DECERR;
    end else begin
      decoded.resp = decoded.legal ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
    file = '0;
    for (int s = 0; s < NUM_FILES; s++) begin
      if (page == PAGE_NUM_W'(s)) file = map[s];
    end
    decoded.bank = '0;
    for (int i = 0; i < FILE_W; i++) begin
      decoded.bank[i%BANK_BITS] ^= file[i];
    end
    decoded.local_file = LOCAL_W'(file >> BANK_BITS);
    return decoded;
  endfunction

  request_t ar_request;
  decoded_t ar_decoded;

  assign ar_request = {arid, araddr, arlen, arsize, arburst};
  assign ar_decoded = decode_read(ar_request, slot_map);

  // operations and beats owed
  logic [OWED_W-1:0] ops_owed_r;
  logic [OWED_W-1:0] beats_owed_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ops_owed_r   <= '0;
      beats_owed_r <= '0;
    end else begin
      ops_owed_r <= ops_owed_r + (ar_hs && ar_decoded.legal ? OWED_W'(arlen) + 1'b1 : '0)
          - OWED_W'(read_push);
      beats_owed_r <= beats_owed_r + (ar_hs ? OWED_W'(arlen) + 1'b1 : '0) - OWED_W'(r_hs);
    end
  end

  // one watched read, and one watched beat of it
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_ON,
    WATCH_DONE
  } watch_e;

  watch_e watch_r;
  request_t watch_request_r;
  decoded_t watch_decoded_r;
  logic [7:0] watch_beat_r;
  logic [OWED_W-1:0] ops_ahead_r;
  logic [OWED_W-1:0] beats_ahead_r;
  logic [8:0] op_count_r;
  logic [7:0] beat_count_r;
  logic tag_known_r;
  logic [TAG_W-1:0] tag_r;
  logic reply_known_r;
  logic [DATA_W-1:0] reply_r;
  logic op_turn;
  logic beat_turn;

  assign op_turn = watch_r == WATCH_ON && watch_decoded_r.legal && ops_ahead_r == '0
      && op_count_r <= 9'(watch_request_r.len);
  assign beat_turn = watch_r == WATCH_ON && beats_ahead_r == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_r <= WATCH_IDLE;
    end else if (watch_r == WATCH_IDLE) begin
      if (ar_hs && pick_read) begin
        watch_r         <= WATCH_ON;
        watch_request_r <= ar_request;
        watch_decoded_r <= ar_decoded;
        watch_beat_r    <= pick_beat;
        ops_ahead_r     <= ops_owed_r - OWED_W'(read_push);
        beats_ahead_r   <= beats_owed_r - OWED_W'(r_hs);
        op_count_r      <= '0;
        beat_count_r    <= '0;
        tag_known_r     <= 1'b0;
        reply_known_r   <= 1'b0;
      end
    end else if (watch_r == WATCH_ON) begin
      if (read_push && ops_ahead_r != '0) ops_ahead_r <= ops_ahead_r - 1'b1;
      if (read_push && op_turn) begin
        op_count_r <= op_count_r + 1'b1;
        if (op_count_r == 9'(watch_beat_r)) begin
          tag_known_r <= 1'b1;
          tag_r <= req.op.tag;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (tag_known_r && !reply_known_r && resp_valid[b] && resp[b].tag == tag_r) begin
          reply_known_r <= 1'b1;
          reply_r <= resp[b].data;
        end
      end
      if (r_hs && !beat_turn) beats_ahead_r <= beats_ahead_r - 1'b1;
      if (r_hs && beat_turn) begin
        beat_count_r <= beat_count_r + 1'b1;
        if (beat_count_r == watch_request_r.len) watch_r <= WATCH_DONE;
      end
    end
  end

  // Induction lemmas of the read path. Beats owed are, in order, those
  // allocated in the read buffer, those of the read engine and those of the
  // address queue, and the watched read covers a run of them.
  localparam logic [2:0] ACTION_ERROR = 3'd0;
  localparam logic [2:0] ACTION_READ = 3'd1;

  function automatic logic [TAG_W-1:0] slot_offset(input int slot, input logic [TAG_W-1:0] first);
    return TAG_W'(slot) - first;
  endfunction

  request_t queued[2];
  decoded_t queued_decoded[2];
  logic [1:0] queued_count;
  logic [OWED_W-1:0] allocated;
  logic [OWED_W-1:0] engine_beats;
  logic [OWED_W-1:0] engine_ops;
  logic [OWED_W-1:0] queued_beats[2];
  logic [OWED_W-1:0] queued_ops[2];
  logic [OWED_W-1:0] remaining;
  logic [OWED_W-1:0] ahead;
  logic [TAG_W-1:0] head;

  always_comb begin
    queued_count = dut.u_ar_fifo.count_r;
    for (int i = 0; i < 2; i++) begin
      queued[i] = dut.u_ar_fifo.entry_r[dut.u_ar_fifo.read_ptr_r^1'(i)];
      queued_decoded[i] = decode_read(queued[i], slot_map);
      queued_beats[i] = 2'(i) < queued_count ? OWED_W'(queued[i].len) + 1'b1 : '0;
      queued_ops[i] = queued_decoded[i].legal ? queued_beats[i] : '0;
    end
    allocated = OWED_W'(dut.u_read_buffer.count_r);
    head = dut.u_read_buffer.head_r;
    engine_beats = dut.rd_valid_r ? OWED_W'(dut.rd_txn_r.beats_left) + 1'b1 : '0;
    engine_ops = dut.rd_valid_r && dut.rd_txn_r.action == ACTION_READ ? engine_beats : '0;
    remaining = OWED_W'(watch_request_r.len) + 1'b1 - OWED_W'(beat_count_r);
    ahead = beats_ahead_r;
  end

  always_comb begin
    if (rst_n) begin
      assert (dut.u_ar_fifo.count_r <= 2 && dut.u_read_buffer.count_r <= TAGS);
      assert (dut.u_ar_fifo.read_ptr_r + dut.u_ar_fifo.count_r[0] == dut.u_ar_fifo.write_ptr_r);
      assert (dut.u_aw_fifo.count_r <= 2 && dut.u_w_fifo.count_r <= 2);
      assert (dut.u_aw_fifo.read_ptr_r + dut.u_aw_fifo.count_r[0] == dut.u_aw_fifo.write_ptr_r);
      assert (dut.u_w_fifo.read_ptr_r + dut.u_w_fifo.count_r[0] == dut.u_w_fifo.write_ptr_r);
      if (dut.u_ar_fifo.count_r != '0)
        assert (dut.u_ar_fifo.head_r == dut.u_ar_fifo.entry_r[dut.u_ar_fifo.read_ptr_r]);
      if (dut.u_aw_fifo.count_r != '0)
        assert (dut.u_aw_fifo.head_r == dut.u_aw_fifo.entry_r[dut.u_aw_fifo.read_ptr_r]);
      if (dut.u_w_fifo.count_r != '0)
        assert (dut.u_w_fifo.head_r == dut.u_w_fifo.entry_r[dut.u_w_fifo.read_ptr_r]);
      assert (dut.u_read_buffer.head_r + dut.u_read_buffer.count_r[TAG_W-1:0]
              == dut.u_read_buffer.tail_r);
      if (dut.hold_r) assert (dut.held_write_r ? dut.wr_push : dut.rd_push);
      if (dut.rd_valid_r)
        assert (dut.rd_txn_r.action == ACTION_READ || dut.rd_txn_r.action == ACTION_ERROR);
      if (dut.rd_valid_r && dut.rd_txn_r.action == ACTION_READ)
        assert (dut.rd_txn_r.kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND, OP_CLAIM,
                                          OP_TOP, OP_REG_READ});
      if (dut.wr_valid_r)
        assert (!(dut.wr_txn_r.kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND, OP_CLAIM,
                                            OP_TOP, OP_REG_READ}));
      if (queued_count != 0 || (dut.rd_valid_r && dut.rd_txn_r.action == ACTION_READ))
        assert (!map_open_r);

      assert (beats_owed_r == allocated + engine_beats + queued_beats[0] + queued_beats[1]);
      assert (ops_owed_r == engine_ops + queued_ops[0] + queued_ops[1]);

      for (int s = 0; s < TAGS; s++) begin
        if (OWED_W'(slot_offset(s, head)) >= allocated)
          assert (!dut.u_read_buffer.done_r[s] && !tag_open_r[s]);
        else assert (dut.u_read_buffer.done_r[s] != tag_open_r[s]);
      end

      if (watch_r == WATCH_ON) begin
        assert (remaining != '0 && remaining <= OWED_W'(watch_request_r.len) + 1'b1);
        assert ((OWED_W + 1)'(ahead) + (OWED_W + 1)'(remaining) <= (OWED_W + 1)'(beats_owed_r)
                && ops_ahead_r <= ops_owed_r);
        if (ahead + remaining > allocated) begin
          if (ahead + remaining <= allocated + engine_beats) begin
            assert (ahead + remaining == allocated + engine_beats && ahead <= allocated);
            assert (dut.rd_txn_r.id == watch_request_r.id
                    && dut.rd_txn_r.resp == watch_decoded_r.resp
                    && dut.rd_txn_r.action == (watch_decoded_r.legal ? ACTION_READ : ACTION_ERROR));
            if (watch_decoded_r.legal)
              assert (dut.rd_txn_r.kind == watch_decoded_r.kind
                      && dut.rd_txn_r.bank == watch_decoded_r.bank
                      && dut.rd_txn_r.local_file == watch_decoded_r.local_file
                      && dut.rd_txn_r.reg_sel == watch_decoded_r.reg_sel
                      && (!watch_decoded_r.wide || dut.rd_txn_r.word == watch_decoded_r.word
                          + WORD_W'(watch_request_r.len - dut.rd_txn_r.beats_left)));
            assert (ops_ahead_r == '0);
            assert (op_count_r == (watch_decoded_r.legal ?
                9'(watch_request_r.len) - 9'(dut.rd_txn_r.beats_left) : '0));
          end else begin
            assert (beat_count_r == '0 && op_count_r == '0 && !tag_known_r);
            assert (ahead == allocated + engine_beats
                    ? queued_count >= 1 && queued[0] == watch_request_r
                      && ops_ahead_r == engine_ops
                    : ahead == allocated + engine_beats + queued_beats[0] && queued_count == 2
                      && queued[1] == watch_request_r
                      && ops_ahead_r == engine_ops + queued_ops[0]);
            assert (queued_decoded[ahead == allocated + engine_beats ? 0 : 1] == watch_decoded_r);
          end
        end else begin
          assert (ops_ahead_r == '0);
          assert (op_count_r == (watch_decoded_r.legal ? 9'(watch_request_r.len) + 1'b1 : '0));
        end

        for (int s = 0; s < TAGS; s++) begin
          logic [OWED_W-1:0] relative;
          logic [OWED_W-1:0] beat;
          relative = OWED_W'(slot_offset(s, head)) - ahead;
          beat = OWED_W'(beat_count_r) + relative;
          if (OWED_W'(slot_offset(s, head)) < allocated && OWED_W'(slot_offset(s, head)) >= ahead
              && relative < remaining) begin
            assert (dut.u_read_buffer.id_r[s] == watch_request_r.id
                    && dut.u_read_buffer.resp_r[s] == watch_decoded_r.resp
                    && dut.u_read_buffer.last_r[s] == (beat == OWED_W'(watch_request_r.len)));
            if (!watch_decoded_r.legal)
              assert (dut.u_read_buffer.done_r[s] && dut.u_read_buffer.data_r[s] == '0);
          end
        end

        if (tag_known_r && watch_beat_r >= beat_count_r) begin
          assert (tag_r == head + TAG_W'(beats_ahead_r) + TAG_W'(watch_beat_r - beat_count_r));
          assert (ahead + OWED_W'(watch_beat_r - beat_count_r) < allocated);
          assert (reply_known_r == dut.u_read_buffer.done_r[tag_r]);
          assert (!reply_known_r || dut.u_read_buffer.data_r[tag_r] == reply_r);
        end
        if (tag_known_r) assert (watch_decoded_r.legal && op_count_r > 9'(watch_beat_r));
        if (reply_known_r) assert (tag_known_r);
        if (watch_decoded_r.legal && op_count_r > 9'(watch_beat_r)) assert (tag_known_r);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
`ifdef PROOF_OPERATION
      if (read_push) assert (ops_owed_r != '0);
      if (read_push && op_turn)
        assert (req.op.kind == watch_decoded_r.kind && req.bank == watch_decoded_r.bank
                && req.op.local_file == watch_decoded_r.local_file
                && (watch_decoded_r.kind != OP_REG_READ || req.op.reg_sel == watch_decoded_r.reg_sel)
                && (!watch_decoded_r.wide
                    || req.op.word == watch_decoded_r.word + WORD_W'(op_count_r)));
`endif

`ifdef PROOF_REPLY
      if (rvalid && beat_turn && !watch_decoded_r.legal) assert (rdata == '0);
      if (rvalid && beat_turn && watch_decoded_r.legal && beat_count_r == watch_beat_r)
        assert (reply_known_r && rdata == reply_r);
`endif

`ifdef PROOF_ORDER
      if (rvalid) assert (beats_owed_r != '0);
      if (rvalid && beat_turn)
        assert (rid == watch_request_r.id && rresp == watch_decoded_r.resp
                && rlast == (beat_count_r == watch_request_r.len));
`endif
    end
  end

  logic unused;
  assign unused = ^{bid, bresp, bvalid, complete_valid, complete_file, complete_id, error, busy};

endmodule
