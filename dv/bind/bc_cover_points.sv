module bc_cover_points #(
    parameter int NUM_BANKS = 8,
    parameter int FILES_PER_BANK = 64,
    parameter int QUEUE_STORE = 7,
    parameter int NUM_FILES = NUM_BANKS * FILES_PER_BANK,
    parameter int REMOTE_OUTSTANDING = 32
) (
    input logic i_clk,
    input logic i_rst_n
);

`ifndef SYNTHESIS
  import bc_pkg::*;

  // state encodings of the units read here
  localparam logic [1:0] MODERATION_OPEN = 2'd1;
  localparam logic [1:0] MODERATION_RELEASED = 2'd2;
  localparam logic [2:0] SWAP_IDLE = 3'd0;
  localparam logic [2:0] Q_RUN = 3'd0;
  localparam logic [2:0] Q_HOLD = 3'd1;
  localparam logic [2:0] Q_DECIDE = 3'd2;
  localparam logic [2:0] Q_STOPPED = 3'd3;
  localparam int SOURCE_DOORBELL = 0;
  localparam int SOURCE_REMOTE = 1;
  localparam int SOURCE_REGISTER = 2;

  default clocking @(posedge i_clk);
  endclocking

  // cover points start in the second cycle after reset, read through the
  // sampled flop so that every simulator leaves out the same cycle
  logic checks_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_on_r <= 1'b0;
    else checks_on_r <= 1'b1;
  end

  default disable iff (!i_rst_n || !$sampled(checks_on_r));

  // claim and doorbell of one file at the bank router in one cycle
  // The claim's tag is kept until its bank answers, and the point is hit when
  // the claim returns the identity that the doorbell sets.
  logic claim_meets_doorbell;
  logic meet_pending_r;
  logic [BANK_W-1:0] meet_bank_r;
  logic [TAG_W-1:0] meet_tag_r;
  logic [WORD_W-1:0] meet_word_r;
  logic [DATA_W-1:0] meet_mask_r;
  logic meet_answered;
  logic [ID_W-1:0] meet_result;
  bank_req_t doorbell_req;
  bank_req_t register_req;

  assign doorbell_req = bc_top.req[SOURCE_DOORBELL];
  assign register_req = bc_top.req[SOURCE_REGISTER];
  assign claim_meets_doorbell = bc_top.req_valid[SOURCE_DOORBELL]
      && bc_top.req_valid[SOURCE_REGISTER] && register_req.op.kind == OP_CLAIM
      && doorbell_req.bank == register_req.bank
      && doorbell_req.op.local_file == register_req.op.local_file;

  always_comb begin
    meet_answered = 1'b0;
    meet_result   = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (meet_bank_r == BANK_W'(b) && bc_top.bank_resp_valid[b]
          && bc_top.bank_resp[b].tag == meet_tag_r) begin
        meet_answered = 1'b1;
        meet_result   = bc_top.bank_resp[b].data[CLAIM_ID_LSB+:ID_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meet_pending_r <= 1'b0;
      meet_bank_r <= '0;
      meet_tag_r <= '0;
      meet_word_r <= '0;
      meet_mask_r <= '0;
    end else if (claim_meets_doorbell) begin
      meet_pending_r <= 1'b1;
      meet_bank_r <= register_req.bank;
      meet_tag_r <= register_req.op.tag;
      meet_word_r <= doorbell_req.op.word;
      meet_mask_r <= doorbell_req.op.data;
    end else if (meet_answered) begin
      meet_pending_r <= 1'b0;
    end
  end

  cp_claim_meets_doorbell :
  cover property (meet_pending_r && meet_answered && meet_result[BIT_W+:WORD_W] == meet_word_r
                  && meet_mask_r == DATA_W'(1) << meet_result[BIT_W-1:0]);

  // remote doorbell port
  bank_req_t remote_req;

  assign remote_req = bc_top.req[SOURCE_REMOTE];

  cp_remote_meets_doorbell :
  cover property (bc_top.req_valid[SOURCE_DOORBELL] && bc_top.req_valid[SOURCE_REMOTE]
                  && doorbell_req.op.kind == OP_SET && remote_req.op.kind == OP_SET
                  && doorbell_req.bank == remote_req.bank);

  cp_remote_busy :
  cover property (bc_top.remote_set_busy);

  // A held port keeps its ready low, so a valid address or data beat that
  // waits under the hold is the point.
  cp_remote_held_waiting :
  cover property (bc_top.power_hold && ((bc_top.i_rd_awvalid && !bc_top.o_rd_awready)
                  || (bc_top.i_rd_wvalid && !bc_top.o_rd_wready)));

  // The form of each write is kept from its address and data handshakes, and
  // the responses come back in address order. A legal doorbell answered
  // SLVERR was refused because its file was closed.
  localparam int REMOTE_PTR_W = $clog2(2 * REMOTE_OUTSTANDING);
  localparam int REMOTE_DEPTH = 1 << REMOTE_PTR_W;

  logic [REMOTE_DEPTH-1:0] remote_aw_legal_r;
  logic [REMOTE_DEPTH-1:0] remote_w_legal_r;
  logic [REMOTE_PTR_W-1:0] remote_aw_head_r;
  logic [REMOTE_PTR_W-1:0] remote_aw_tail_r;
  logic [REMOTE_PTR_W-1:0] remote_w_head_r;
  logic [REMOTE_PTR_W-1:0] remote_w_tail_r;
  logic remote_beat_legal_r;
  logic remote_aw_taken;
  logic remote_w_taken;
  logic remote_b_taken;
  logic remote_aw_legal;
  logic remote_beat_legal;

  assign remote_aw_taken = bc_top.i_rd_awvalid && bc_top.o_rd_awready;
  assign remote_w_taken = bc_top.i_rd_wvalid && bc_top.o_rd_wready;
  assign remote_b_taken = bc_top.o_rd_bvalid && bc_top.i_rd_bready;
  assign remote_aw_legal = bc_top.i_rd_awlen == '0 && bc_top.i_rd_awsize == AXI_SIZE_4B
      && (bc_top.i_rd_awburst == AXI_BURST_FIXED || bc_top.i_rd_awburst == AXI_BURST_INCR)
      && bc_top.i_rd_awaddr[PAGE_W-1:0] == DB_SET
      && 64'(bc_top.i_rd_awaddr) < 64'(NUM_FILES) * PAGE_BYTES;
  assign remote_beat_legal = bc_top.i_rd_wstrb == AXI_STRB_W'(8'h0F);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remote_aw_legal_r <= '0;
      remote_w_legal_r <= '0;
      remote_aw_head_r <= '0;
      remote_aw_tail_r <= '0;
      remote_w_head_r <= '0;
      remote_w_tail_r <= '0;
      remote_beat_legal_r <= 1'b1;
    end else begin
      if (remote_aw_taken) begin
        remote_aw_legal_r[remote_aw_tail_r] <= remote_aw_legal;
        remote_aw_tail_r <= remote_aw_tail_r + 1'b1;
      end
      if (remote_w_taken && bc_top.i_rd_wlast) begin
        remote_w_legal_r[remote_w_tail_r] <= remote_beat_legal_r && remote_beat_legal;
        remote_w_tail_r <= remote_w_tail_r + 1'b1;
        remote_beat_legal_r <= 1'b1;
      end else if (remote_w_taken) begin
        remote_beat_legal_r <= remote_beat_legal_r && remote_beat_legal;
      end
      if (remote_b_taken) begin
        remote_aw_head_r <= remote_aw_head_r + 1'b1;
        remote_w_head_r <= remote_w_head_r + 1'b1;
      end
    end
  end

  cp_remote_closed_refusal :
  cover property (remote_b_taken && bc_top.o_rd_bresp == AXI_RESP_SLVERR
                  && remote_aw_head_r != remote_aw_tail_r && remote_w_head_r != remote_w_tail_r
                  && remote_aw_legal_r[remote_aw_head_r] && remote_w_legal_r[remote_w_head_r]);

  // bank queues
  logic [NUM_BANKS-1:0] queue_full;
  logic [NUM_BANKS-1:0] queue_merge;
  logic [NUM_BANKS-1:0] queue_sets_max;
  logic [NUM_BANKS-1:0] queue_holds_set;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    logic [QUEUE_STORE-1:0] store_set;

    for (genvar i = 0; i < QUEUE_STORE; i++) begin : g_entry
      assign store_set[i] = bc_top.g_bank[b].u_slice.u_coalescer.store_valid_r[i]
          && bc_top.g_bank[b].u_slice.u_coalescer.store_r[i].op.kind == OP_SET;
    end

    assign queue_full[b] = bc_top.g_bank[b].u_slice.u_coalescer.full_r;
    assign queue_merge[b] = bc_top.g_bank[b].u_slice.u_coalescer.merge;
    assign queue_sets_max[b] = bc_top.g_bank[b].u_slice.u_coalescer.head_valid_r
        && bc_top.g_bank[b].u_slice.u_coalescer.head_r.op.kind == OP_SET
        && bc_top.g_bank[b].u_slice.u_coalescer.head_r.op.sets == '1;
    assign queue_holds_set[b] = store_set != '0 || (bc_top.g_bank[b].u_slice.u_coalescer.head_valid_r
        && bc_top.g_bank[b].u_slice.u_coalescer.head_r.op.kind == OP_SET);
  end

  cp_queue_full :
  cover property (queue_full != '0);
  cp_queue_merge :
  cover property (queue_merge != '0);
  cp_queue_sets_max :
  cover property (queue_sets_max != '0);

  // guest file swap
  cp_swap_sets_every_bank :
  cover property (bc_top.u_remap.state_r != SWAP_IDLE && queue_holds_set == '1);

  // quiescence request and doorbell
  // The deny point counts a doorbell shown from the request to its decision,
  // and the accept point one shown while the block is quiescent.
  logic doorbell_shown;
  logic request_open;
  logic request_met_r;

  assign doorbell_shown = bc_top.i_db_awvalid || bc_top.i_db_wvalid;
  assign request_open = (bc_top.u_power.state_r == Q_RUN && !bc_top.i_qreqn)
      || bc_top.u_power.state_r == Q_HOLD || bc_top.u_power.state_r == Q_DECIDE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) request_met_r <= 1'b0;
    else if (!request_open) request_met_r <= 1'b0;
    else if (doorbell_shown) request_met_r <= 1'b1;
  end

  cp_qreq_doorbell_deny :
  cover property (bc_top.u_power.state_r == Q_DECIDE && !bc_top.u_power.accept
                  && (request_met_r || doorbell_shown));
  cp_qreq_doorbell_accept :
  cover property (bc_top.u_power.state_r == Q_STOPPED && doorbell_shown);

  // error responses
  cp_db_write_slverr :
  cover property (bc_top.o_db_bvalid && bc_top.i_db_bready && bc_top.o_db_bresp == AXI_RESP_SLVERR);
  cp_db_write_decerr :
  cover property (bc_top.o_db_bvalid && bc_top.i_db_bready && bc_top.o_db_bresp == AXI_RESP_DECERR);
  cp_db_read_slverr :
  cover property (bc_top.o_db_rvalid && bc_top.i_db_rready && bc_top.o_db_rresp == AXI_RESP_SLVERR);
  cp_db_read_decerr :
  cover property (bc_top.o_db_rvalid && bc_top.i_db_rready && bc_top.o_db_rresp == AXI_RESP_DECERR);
  cp_reg_write_slverr :
  cover property (bc_top.o_rg_bvalid && bc_top.i_rg_bready && bc_top.o_rg_bresp == AXI_RESP_SLVERR);
  cp_reg_write_decerr :
  cover property (bc_top.o_rg_bvalid && bc_top.i_rg_bready && bc_top.o_rg_bresp == AXI_RESP_DECERR);
  cp_reg_read_slverr :
  cover property (bc_top.o_rg_rvalid && bc_top.i_rg_rready && bc_top.o_rg_rresp == AXI_RESP_SLVERR);
  cp_reg_read_decerr :
  cover property (bc_top.o_rg_rvalid && bc_top.i_rg_rready && bc_top.o_rg_rresp == AXI_RESP_DECERR);

  logic apb_error;
  assign apb_error = bc_top.i_apb_psel && bc_top.i_apb_penable && bc_top.o_apb_pready
      && bc_top.o_apb_pslverr;

  cp_apb_write_error :
  cover property (apb_error && bc_top.i_apb_pwrite);
  cp_apb_read_error :
  cover property (apb_error && !bc_top.i_apb_pwrite);

  // moderation releases
  logic [NUM_BANKS-1:0][FILES_PER_BANK-1:0] release_count;
  logic [NUM_BANKS-1:0][FILES_PER_BANK-1:0] release_timer;
  logic [NUM_BANKS-1:0][FILES_PER_BANK-1:0] release_urgent;
  logic [NUM_BANKS-1:0][FILES_PER_BANK-1:0] release_unlimited;
  logic [NUM_BANKS-1:0][FILES_PER_BANK-1:0] window_closed;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_moderation
    for (genvar f = 0; f < FILES_PER_BANK; f++) begin : g_file
      logic released;
      logic unmoderated;

      assign unmoderated = bc_top.g_bank[b].u_slice.u_deliver.u_moderation.unmoderated[f];
      assign released = bc_top.g_bank[b].u_slice.u_deliver.u_moderation.state_r[f] != MODERATION_RELEASED
          && bc_top.g_bank[b].u_slice.u_deliver.u_moderation.g_file[f].state_nxt == MODERATION_RELEASED;

      assign release_unlimited[b][f] = released && unmoderated;
      assign release_count[b][f] = released && !unmoderated
          && bc_top.g_bank[b].u_slice.u_deliver.u_moderation.g_file[f].count_hit;
      assign release_timer[b][f] = released && !unmoderated
          && !bc_top.g_bank[b].u_slice.u_deliver.u_moderation.g_file[f].count_hit
          && bc_top.g_bank[b].u_slice.u_deliver.u_moderation.g_file[f].timer_hit;
      assign window_closed[b][f] =
          bc_top.g_bank[b].u_slice.u_deliver.u_moderation.state_r[f] == MODERATION_OPEN
          && bc_top.g_bank[b].u_slice.u_deliver.u_moderation.g_file[f].closing;

      // the line rises on urgency alone while the file is held
      assign release_urgent[b][f] = bc_top.g_bank[b].u_slice.u_deliver.i_best_known[f]
          && bc_top.g_bank[b].u_slice.u_deliver.deliverable[f] && bc_top.g_bank[b].u_slice.u_deliver.urgent[f]
          && !bc_top.g_bank[b].u_slice.u_deliver.released[f] && !bc_top.g_bank[b].u_slice.u_deliver.level_r[f];
    end
  end

  cp_release_count :
  cover property (release_count != '0);
  cp_release_timer :
  cover property (release_timer != '0);
  cp_release_urgency :
  cover property (release_urgent != '0);
  cp_release_no_limit :
  cover property (release_unlimited != '0);
  cp_window_closed_held :
  cover property (window_closed != '0);

  // steering picks, taken as a steered message enters the candidate stage
  logic steer_enter;
  logic steer_empty;
  logic steer_awake;
  logic steer_waking;

  assign steer_enter = bc_top.u_steering.in_valid_r && bc_top.u_steering.cand_ready
      && bc_top.u_steering.in_msg_r.steer;
  assign steer_empty = bc_top.u_steering.in_row_r == '0;
  assign steer_awake = bc_top.u_steering.awake_members != '0;
  assign steer_waking = bc_top.u_steering.waking_members != '0;

  cp_steer_awake_member :
  cover property (steer_enter && steer_awake);
  cp_steer_waking_member :
  cover property (steer_enter && !steer_awake && steer_waking);
  cp_steer_woken_core :
  cover property (steer_enter && !steer_empty && !steer_awake && !steer_waking);
  cp_steer_empty_set :
  cover property (steer_enter && steer_empty);

  // level source completion
  cp_level_complete_match :
  cover property (bc_top.u_gateway.complete_hit_r != '0);

  // doorbell rate limiters, index 0 the doorbell port and 1 the remote port
  localparam int PORTS = 2;

  logic [PORTS-1:0]                                    limit_refuse;
  logic [PORTS-1:0]                                    limit_paired;
  logic [PORTS-1:0][ DEVICE_ID_W-1:0]                  limit_device;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_enable;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_match;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_hit;
  logic [PORTS-1:0][NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] limit_value;
  logic [PORTS-1:0][NUM_LIMITERS-1:0][DEVICE_ID_W-1:0] limit_mask;
  logic [PORTS-1:0][NUM_LIMITERS-1:0][     RATE_W-1:0] limit_rate;
  logic [PORTS-1:0][NUM_LIMITERS-1:0][    BURST_W-1:0] limit_burst;
  logic [PORTS-1:0][NUM_LIMITERS-1:0][    BURST_W-1:0] limit_tokens;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_take;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_refused;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_cfg_fill;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_checked;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_selected;
  logic [PORTS-1:0][NUM_LIMITERS-1:0]                  limit_clear;
  logic [PORTS-1:0]                                    limit_match_write;
  logic [PORTS-1:0]                                    limit_cfg_write;
  logic [PORTS-1:0][ DEVICE_ID_W-1:0]                  limit_write_value;
  logic [PORTS-1:0][ DEVICE_ID_W-1:0]                  limit_write_mask;
  logic [PORTS-1:0]                                    limit_write_enable;
  logic [PORTS-1:0][     BURST_W-1:0]                  limit_write_burst;

  assign limit_refuse[0] = bc_top.u_doorbell_port.refuse;
  assign limit_paired[0] = bc_top.u_doorbell_port.complete && bc_top.u_doorbell_port.txn_new.is_set;
  assign limit_device[0] = bc_top.u_doorbell_port.u_limit.i_device;
  assign limit_enable[0] = bc_top.u_doorbell_port.u_limit.enable_r;
  assign limit_match[0] = bc_top.u_doorbell_port.u_limit.match;
  assign limit_hit[0] = bc_top.u_doorbell_port.u_limit.o_hit;
  assign limit_value[0] = bc_top.u_doorbell_port.u_limit.value_r;
  assign limit_mask[0] = bc_top.u_doorbell_port.u_limit.mask_r;
  assign limit_rate[0] = bc_top.u_doorbell_port.u_limit.rate_r;
  assign limit_burst[0] = bc_top.u_doorbell_port.u_limit.burst_r;
  assign limit_tokens[0] = bc_top.u_doorbell_port.u_limit.tokens_r;
  assign limit_take[0] = bc_top.u_doorbell_port.u_limit.take;
  assign limit_refused[0] = bc_top.u_doorbell_port.u_limit.refused;
  assign limit_cfg_fill[0] = bc_top.u_doorbell_port.u_limit.cfg_fill;
  assign limit_checked[0]      = bc_top.u_doorbell_port.u_limit.i_check_hit
      & {NUM_LIMITERS{bc_top.u_doorbell_port.u_limit.i_check_valid}};
  assign limit_selected[0] = bc_top.u_doorbell_port.u_limit.write_sel;
  assign limit_clear[0] = bc_top.u_doorbell_port.u_limit.clear;
  assign limit_match_write[0] = bc_top.u_doorbell_port.u_limit.i_match_write;
  assign limit_cfg_write[0] = bc_top.u_doorbell_port.u_limit.i_cfg_write;
  assign limit_write_value[0] = bc_top.u_doorbell_port.u_limit.i_write_value;
  assign limit_write_mask[0] = bc_top.u_doorbell_port.u_limit.i_write_mask;
  assign limit_write_enable[0] = bc_top.u_doorbell_port.u_limit.i_write_enable;
  assign limit_write_burst[0] = bc_top.u_doorbell_port.u_limit.i_write_burst;

  assign limit_refuse[1] = bc_top.u_remote_port.refuse;
  assign limit_paired[1] = bc_top.u_remote_port.complete && bc_top.u_remote_port.txn_new.is_set;
  assign limit_device[1] = bc_top.u_remote_port.u_limit.i_device;
  assign limit_enable[1] = bc_top.u_remote_port.u_limit.enable_r;
  assign limit_match[1] = bc_top.u_remote_port.u_limit.match;
  assign limit_hit[1] = bc_top.u_remote_port.u_limit.o_hit;
  assign limit_value[1] = bc_top.u_remote_port.u_limit.value_r;
  assign limit_mask[1] = bc_top.u_remote_port.u_limit.mask_r;
  assign limit_rate[1] = bc_top.u_remote_port.u_limit.rate_r;
  assign limit_burst[1] = bc_top.u_remote_port.u_limit.burst_r;
  assign limit_tokens[1] = bc_top.u_remote_port.u_limit.tokens_r;
  assign limit_take[1] = bc_top.u_remote_port.u_limit.take;
  assign limit_refused[1] = bc_top.u_remote_port.u_limit.refused;
  assign limit_cfg_fill[1] = bc_top.u_remote_port.u_limit.cfg_fill;
  assign limit_checked[1]      = bc_top.u_remote_port.u_limit.i_check_hit
      & {NUM_LIMITERS{bc_top.u_remote_port.u_limit.i_check_valid}};
  assign limit_selected[1] = bc_top.u_remote_port.u_limit.write_sel;
  assign limit_clear[1] = bc_top.u_remote_port.u_limit.clear;
  assign limit_match_write[1] = bc_top.u_remote_port.u_limit.i_match_write;
  assign limit_cfg_write[1] = bc_top.u_remote_port.u_limit.i_cfg_write;
  assign limit_write_value[1] = bc_top.u_remote_port.u_limit.i_write_value;
  assign limit_write_mask[1] = bc_top.u_remote_port.u_limit.i_write_mask;
  assign limit_write_enable[1] = bc_top.u_remote_port.u_limit.i_write_enable;
  assign limit_write_burst[1] = bc_top.u_remote_port.u_limit.i_write_burst;

  // events of each limiter
  // A configuration write counts when it completes in the pairing cycle of a
  // doorbell that would set, and its change decides that doorbell's limiter.
  logic [PORTS-1:0][NUM_LIMITERS-1:0] tick_take;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] quiesce_fill;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] check_in_fill;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] take_in_fill;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] enable_at_pairing;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] match_at_pairing;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] burst_at_pairing;
  logic [PORTS-1:0][NUM_LIMITERS-1:0] clear_at_refusal;

  for (genvar p = 0; p < PORTS; p++) begin : g_limit_port
    for (genvar l = 0; l < NUM_LIMITERS; l++) begin : g_limiter
      logic fits_old;
      logic fits_new;
      logic first;
      logic cfg_written;
      logic match_written;

      assign fits_old = ((limit_device[p] ^ limit_value[p][l]) & limit_mask[p][l]) == '0;
      assign fits_new = ((limit_device[p] ^ limit_write_value[p]) & limit_write_mask[p]) == '0;
      if (l == 0) begin : g_first
        assign first = 1'b1;
      end else begin : g_later
        assign first = limit_match[p][l-1:0] == '0;
      end
      assign cfg_written = limit_paired[p] && limit_cfg_write[p] && limit_selected[p][l];
      assign match_written = limit_paired[p] && limit_match_write[p] && limit_selected[p][l];

      assign tick_take[p][l] = bc_top.rate_tick && limit_take[p][l] && limit_rate[p][l] != '0
          && !limit_cfg_fill[p][l] && !bc_top.limit_fill;
      assign quiesce_fill[p][l] = bc_top.limit_fill && limit_enable[p][l]
          && limit_tokens[p][l] < limit_burst[p][l];
      assign check_in_fill[p][l] = limit_checked[p][l] && limit_cfg_fill[p][l];
      assign take_in_fill[p][l] = limit_take[p][l] && limit_cfg_fill[p][l];
      assign enable_at_pairing[p][l] = cfg_written && fits_old && first
          && limit_write_enable[p] != limit_enable[p][l];
      assign match_at_pairing[p][l] = match_written && limit_enable[p][l] && first
          && fits_old != fits_new;
      assign burst_at_pairing[p][l] = cfg_written && limit_hit[p][l] && limit_write_enable[p]
          && limit_write_burst[p] != limit_burst[p][l];
      assign clear_at_refusal[p][l] = limit_clear[p][l] && limit_refused[p][l];
    end
  end

  cp_limit_throttle_doorbell :
  cover property (limit_refuse[0]);
  cp_limit_throttle_remote :
  cover property (limit_refuse[1]);
  cp_limit_tick_meets_take :
  cover property (tick_take != '0);
  cp_limit_quiesce_fill :
  cover property (quiesce_fill != '0);
  cp_limit_check_in_cfg_fill :
  cover property (check_in_fill != '0);
  cp_limit_take_lost_in_fill :
  cover property (take_in_fill != '0);
  cp_limit_enable_at_pairing :
  cover property (enable_at_pairing != '0);
  cp_limit_match_at_pairing :
  cover property (match_at_pairing != '0);
  cp_limit_burst_at_pairing :
  cover property (burst_at_pairing != '0);
  cp_limit_throttled_clear_meets_refusal :
  cover property (clear_at_refusal != '0);

  // The port's throttle reaches the counter one cycle later, so the clear
  // meets the registered event.
  cp_limit_count_clear_meets_throttle :
  cover property ((bc_top.u_apb_cfg.wr_db_throttle_count && bc_top.u_apb_cfg.db_throttle_r)
                  || (bc_top.u_apb_cfg.wr_remote_throttle_count
                      && bc_top.u_apb_cfg.remote_throttle_r));
`endif

endmodule

bind bc_top bc_cover_points #(
    .NUM_BANKS     (NUM_BANKS),
    .FILES_PER_BANK(FILES_PER_BANK),
    .NUM_FILES     (NUM_FILES)
) u_cover_points (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
