module bc_steering
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int NUM_CORE_SETS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_cfg_valid,
    input  cfg_req_t                  i_cfg_req,
    output logic                      o_cfg_done,
    output logic     [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                      o_cfg_error,

    input  logic       i_valid,
    input  wired_msg_t i_msg,
    output logic       o_ready,
    output logic       o_valid,
    output wired_msg_t o_msg,
    input  logic       i_ready,

    input logic [NUM_CORES-1:0] i_core_awake,
    input logic [NUM_CORES-1:0] i_core_waking,

    output logic o_idle
);

  localparam int SET_BITS = CORE_SET_WORDS * APB_DATA_W;
  localparam int WORD_SEL_W = $clog2(CORE_SET_WORDS);
  localparam int GROUP_BITS = 16;
  localparam int GROUP_SEL_W = $clog2(GROUP_BITS);
  localparam int GROUPS = (NUM_CORES + GROUP_BITS - 1) / GROUP_BITS;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int GROUP_SLOTS = 1 << GROUP_W;
  localparam logic [CORE_W-1:0] LAST_CORE = CORE_W'(NUM_CORES - 1);

  // lowest core of a vector, in two levels of sixteen
  function automatic logic [CORE_W-1:0] first_core(input logic [NUM_CORES-1:0] cores);
    logic [GROUP_SLOTS*GROUP_BITS-1:0] padded;
    logic [GROUP_SLOTS-1:0][GROUP_SEL_W-1:0] group_first;
    logic [GROUP_W-1:0] group;
    padded = (GROUP_SLOTS * GROUP_BITS)'(cores);
    group  = '0;
    for (int g = GROUP_SLOTS - 1; g >= 0; g--) begin
      group_first[g] = '0;
      for (int b = GROUP_BITS - 1; b >= 0; b--) begin
        if (padded[g*GROUP_BITS+b]) group_first[g] = GROUP_SEL_W'(b);
      end
      if (|padded[g*GROUP_BITS+:GROUP_BITS]) group = GROUP_W'(g);
    end
    return CORE_W'({group, group_first[group]});
  endfunction

  logic [NUM_CORES-1:0] member_r[NUM_CORE_SETS];
  logic [NUM_CORE_SETS-1:0][CORE_W-1:0] pointer_r;

  logic cfg_done_r;
  logic [APB_DATA_W-1:0] cfg_rdata_r;
  logic [CORE_SET_W-1:0] cfg_set;
  logic [WORD_SEL_W-1:0] cfg_word;
  logic [SET_BITS-1:0] cfg_row;
  logic [SET_BITS-1:0] cfg_written_row;

  logic in_ready;
  logic cand_ready;
  logic out_ready;

  // entry stage
  logic in_valid_r;
  wired_msg_t in_msg_r;
  logic [NUM_CORES-1:0] in_row_r;
  logic [NUM_CORES-1:0] entry_row;

  // candidate stage
  logic [NUM_CORES-1:0] awake_members;
  logic [NUM_CORES-1:0] waking_members;
  logic cand_valid_r;
  wired_msg_t cand_msg_r;
  logic [NUM_CORES-1:0] cand_r;
  logic [CORE_W-1:0] cand_first_r;
  logic cand_fallback_r;
  logic cand_empty_r;
  logic [CORE_W-1:0] entry_pointer;
  logic [CORE_W-1:0] cand_pointer_r;

  // pick stage
  logic [CORE_W-1:0] pointer;
  logic [NUM_CORES-1:0] pointer_onehot;
  logic [NUM_CORES-1:0] after_pointer;
  logic [NUM_CORES-1:0] later;
  logic keep_pointer;
  logic [CORE_W-1:0] pick;
  logic pick_fire;
  wired_msg_t steered_msg;
  logic out_valid_r;
  wired_msg_t out_msg_r;

  // configuration window
  assign cfg_word = i_cfg_req.addr[2+:WORD_SEL_W];
  assign cfg_set  = i_cfg_req.addr[2+WORD_SEL_W+:CORE_SET_W];

  always_comb begin
    cfg_row = '0;
    for (int k = 0; k < NUM_CORE_SETS; k++) begin
      if (cfg_set == CORE_SET_W'(k)) cfg_row = SET_BITS'(member_r[k]);
    end
  end

  always_comb begin
    cfg_written_row = cfg_row;
    cfg_written_row[cfg_word*APB_DATA_W+:APB_DATA_W] = i_cfg_req.wdata;
  end

  // bits of cores at or above NUM_CORES are dropped
  logic unused_row_bits;
  assign unused_row_bits = ^cfg_written_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_done_r  <= 1'b0;
      cfg_rdata_r <= '0;
    end else begin
      cfg_done_r <= i_cfg_valid;
      cfg_rdata_r <= i_cfg_valid && !i_cfg_req.write ?
          cfg_row[cfg_word*APB_DATA_W+:APB_DATA_W] : '0;
    end
  end

  assign o_cfg_done  = cfg_done_r;
  assign o_cfg_rdata = cfg_rdata_r;
  assign o_cfg_error = 1'b0;

  // membership and pointers
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CORE_SETS; k++) begin
      if (!i_rst_n) begin
        member_r[k]  <= '0;
        pointer_r[k] <= LAST_CORE;
      end else begin
        if (i_cfg_valid && i_cfg_req.write && cfg_set == CORE_SET_W'(k)) begin
          member_r[k] <= cfg_written_row[NUM_CORES-1:0];
        end
        if (pick_fire && cand_msg_r.core_set == CORE_SET_W'(k)) pointer_r[k] <= pick;
      end
    end
  end

  // stage handshakes
  assign out_ready  = !out_valid_r || i_ready;
  assign cand_ready = !cand_valid_r || out_ready;
  assign in_ready   = !in_valid_r || cand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      cand_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (in_ready) in_valid_r <= i_valid;
      if (cand_ready) cand_valid_r <= in_valid_r;
      if (out_ready) out_valid_r <= cand_valid_r;
    end
  end

  // entry: members of the set
  always_comb begin
    entry_row = '0;
    for (int k = 0; k < NUM_CORE_SETS; k++) begin
      if (i_msg.core_set == CORE_SET_W'(k)) entry_row = member_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_ready && i_valid) begin
      in_msg_r <= i_msg;
      in_row_r <= entry_row;
    end
  end

  // candidates: awake members, else members that will wake anyway, else all
  // members, where the pick stage keeps the pointer's core if it is one
  assign awake_members  = in_row_r & i_core_awake;
  assign waking_members = in_row_r & i_core_waking;

  always_ff @(posedge i_clk) begin
    if (cand_ready && in_valid_r) begin
      cand_msg_r   <= in_msg_r;
      cand_empty_r <= in_row_r == '0;
      if (awake_members != '0) begin
        cand_r          <= awake_members;
        cand_first_r    <= first_core(awake_members);
        cand_fallback_r <= 1'b0;
      end else if (waking_members != '0) begin
        cand_r          <= waking_members;
        cand_first_r    <= first_core(waking_members);
        cand_fallback_r <= 1'b0;
      end else begin
        cand_r          <= in_row_r;
        cand_first_r    <= first_core(in_row_r);
        cand_fallback_r <= 1'b1;
      end
    end
  end

  // The set's pointer is read a stage early to keep the set decode off the
  // pick path. A message of the same set right behind one that leaves the
  // pick stage in the same cycle takes that pick, as the pointer will.
  always_comb begin
    entry_pointer = '0;
    for (int k = 0; k < NUM_CORE_SETS; k++) begin
      if (in_msg_r.core_set == CORE_SET_W'(k)) entry_pointer = pointer_r[k];
    end
    if (pick_fire && cand_msg_r.core_set == in_msg_r.core_set) entry_pointer = pick;
  end

  always_ff @(posedge i_clk) begin
    if (cand_ready && in_valid_r) cand_pointer_r <= entry_pointer;
  end

  // pick: first candidate after the pointer, wrapping
  assign pointer = cand_pointer_r;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      pointer_onehot[c] = pointer == CORE_W'(c);
      after_pointer[c]  = CORE_W'(c) > pointer;
    end
  end

  // A sleeping set keeps its last pick while that core will not wake by
  // itself, so a burst wakes one core and not one per message.
  assign keep_pointer = cand_fallback_r && (cand_r & pointer_onehot) != '0;
  assign later = cand_r & after_pointer;

  always_comb begin
    if (keep_pointer) pick = pointer;
    else if (later != '0) pick = first_core(later);
    else pick = cand_first_r;
  end

  always_comb begin
    steered_msg = cand_msg_r;
    if (cand_msg_r.steer) begin
      steered_msg.no_member = cand_empty_r;
      steered_msg.core      = cand_empty_r ? '0 : pick;
    end
  end

  assign pick_fire = cand_valid_r && out_ready && cand_msg_r.steer && !cand_empty_r;

  always_ff @(posedge i_clk) begin
    if (out_ready && cand_valid_r) out_msg_r <= steered_msg;
  end

  assign o_ready = in_ready;
  assign o_valid = out_valid_r;
  assign o_msg   = out_msg_r;
  assign o_idle  = !in_valid_r && !cand_valid_r && !out_valid_r;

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
  assert property (i_valid && !o_ready |=> i_valid && $stable(i_msg));
  assert property (o_valid && !i_ready |=> o_valid && $stable(o_msg));

  // unsteered messages pass unchanged
  assert property (cand_valid_r && out_ready && !cand_msg_r.steer |=> o_msg == $past(cand_msg_r));

  // pick rules
  logic [NUM_CORES-1:0] pick_onehot;
  logic [NUM_CORES-1:0] skipped;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      pick_onehot[c] = pick == CORE_W'(c);
      if (pick > pointer) skipped[c] = CORE_W'(c) > pointer && CORE_W'(c) < pick;
      else skipped[c] = CORE_W'(c) > pointer || CORE_W'(c) < pick;
    end
  end

  assert property (cand_valid_r && cand_empty_r |-> cand_r == '0);
  assert property (pick_fire |-> (cand_r & pick_onehot) != '0);
  assert property (pick_fire && !keep_pointer |-> (cand_r & skipped) == '0);
  assert property (cand_valid_r |-> cand_first_r == first_core(cand_r));

  // The condition is written out in the property because Verilator evaluated a
  // local net of this generate block out of step with the pointer.
  for (genvar k = 0; k < NUM_CORE_SETS; k++) begin : g_pointer_check
    localparam logic [CORE_SET_W-1:0] SET = CORE_SET_W'(k);

    assert property (int'(pointer_r[k]) < NUM_CORES);
    assert property (cand_valid_r && cand_msg_r.core_set == SET |-> pointer == pointer_r[k]);
    assert property ($changed(pointer_r[k]) |-> $past(pick_fire && cand_msg_r.core_set == SET));
  end
`endif

endmodule
