module bc_power
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_bus_active,
    input  logic                 i_active,
    input  logic                 i_idle,
    input  logic [NUM_CORES-1:0] i_core_line,
    output logic                 o_hold,
    input  logic [NUM_CORES-1:0] i_wake_ack,
    input  logic [NUM_CORES-1:0] i_core_awake,
    output logic [NUM_CORES-1:0] o_core_awake,
    output logic [NUM_CORES-1:0] o_wake_req,
    input  logic                 i_qreqn,
    output logic                 o_qacceptn,
    output logic                 o_qdeny,
    output logic                 o_qactive,
    output logic                 o_fill
);

  typedef enum logic [2:0] {
    Q_RUN,
    Q_HOLD,
    Q_DECIDE,
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  logic                     qreqn_view;
  logic     [NUM_CORES-1:0] wake_ack_view;
  logic     [NUM_CORES-1:0] core_awake_view;
  logic     [NUM_CORES-1:0] wake_req_r;
  logic     [NUM_CORES-1:0] wake_req_nxt;
  q_state_e                 state_r;
  q_state_e                 state_nxt;
  logic                     hold_r;
  logic                     qacceptn_r;
  logic                     qdeny_r;
  logic                     quiet_r;
  logic                     sleeping_line;
  logic                     waking_any;
  logic                     handshake_open;
  logic                     active;
  logic                     quiet;
  logic                     accept;

  // input synchronizers
  // The views reset to no request, acknowledge high and core asleep, so that
  // nothing starts before the inputs have passed both stages.
  bc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_qreqn),
      .o_q    (qreqn_view)
  );

  bc_sync #(
      .WIDTH      (NUM_CORES),
      .RESET_VALUE({NUM_CORES{1'b1}})
  ) u_wake_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_wake_ack),
      .o_q    (wake_ack_view)
  );

  bc_sync #(
      .WIDTH      (NUM_CORES),
      .RESET_VALUE({NUM_CORES{1'b0}})
  ) u_core_awake_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_core_awake),
      .o_q    (core_awake_view)
  );

  assign o_core_awake = core_awake_view;

  // wake handshake
  // A request waits for the acknowledge of the previous one to fall, also
  // after reset, so the four phases never overlap.
  assign wake_req_nxt = ~wake_ack_view & (wake_req_r | (i_core_line & ~core_awake_view));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_req_r <= '0;
    else wake_req_r <= wake_req_nxt;
  end

  assign o_wake_req = wake_req_r;

  // activity seen at the ports
  // o_qactive stays combinational so that it also rises while the clock is
  // stopped. It includes every unit that is not idle, so work already inside
  // the block keeps the clock running. i_active holds the raw wired pin
  // compare, which reaches only this output and no flop. The reset input masks
  // it directly, because a registered mask would still hold it low in the
  // first cycle after reset.
  // A sleeping core counts from its pin until its view has caught up, so a
  // core that falls asleep with the clock stopped still asks for the clock.
  // An open request keeps the clock until its acknowledge has been sampled,
  // because it can open after an acceptance.
  assign sleeping_line = (i_core_line & ~core_awake_view) != '0;
  assign waking_any = (wake_req_r | (i_core_line & ~(i_core_awake & core_awake_view))) != '0;
  assign active = i_bus_active || i_active || waking_any || !i_idle;
  assign o_qactive = active && i_rst_n;

  // q-channel
  // Ready outputs are held low from the cycle after the view of the request
  // falls.
  // The quiet state is registered in the first held cycle and checked again in
  // the second, so a transfer taken just before the hold is seen.
  assign handshake_open = wake_req_r != '0 || wake_ack_view != '0;
  assign quiet = i_idle && !i_bus_active && !sleeping_line && !handshake_open;
  assign accept = quiet_r && quiet;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      Q_RUN:     if (!qreqn_view) state_nxt = Q_HOLD;
      Q_HOLD:    state_nxt = Q_DECIDE;
      Q_DECIDE:  state_nxt = accept ? Q_STOPPED : Q_DENIED;
      Q_STOPPED: if (qreqn_view) state_nxt = Q_RUN;
      Q_DENIED:  if (qreqn_view) state_nxt = Q_RUN;
      default:   state_nxt = Q_RUN;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= Q_RUN;
      hold_r     <= 1'b0;
      qacceptn_r <= 1'b1;
      qdeny_r    <= 1'b0;
      quiet_r    <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      hold_r     <= state_nxt == Q_HOLD || state_nxt == Q_DECIDE || state_nxt == Q_STOPPED;
      qacceptn_r <= state_nxt != Q_STOPPED;
      qdeny_r    <= state_nxt == Q_DENIED;
      quiet_r    <= quiet;
    end
  end

  assign o_hold     = hold_r;
  assign o_qacceptn = qacceptn_r;
  assign o_qdeny    = qdeny_r;

  // rate limiter fill in the cycle whose ending edge raises o_qacceptn
  assign o_fill     = state_r == Q_STOPPED && qreqn_view;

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

  // views lag their pins by two edges from the second edge after reset
  logic [1:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= '0;
    else settled_r <= {settled_r[0], 1'b1};
  end

  assert property (settled_r[1] |-> qreqn_view == $past(i_qreqn, 2));
  assert property (settled_r[1] |-> wake_ack_view == $past(i_wake_ack, 2));
  assert property (settled_r[1] |-> core_awake_view == $past(i_core_awake, 2));
  assert property (!settled_r[1] |-> qreqn_view && wake_ack_view == '1 && core_awake_view == '0);

  // After a reset the power controller may still acknowledge a request that
  // the reset withdrew, once, before the next request of the core. Such an
  // acknowledge may fall at any time, also after a new request has risen.
  logic [NUM_CORES-1:0] late_ack_r;
  logic [NUM_CORES-1:0] late_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) late_ack_r <= '1;
    else late_ack_r <= late_ack_r & ~o_wake_req & ~i_wake_ack;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) late_high_r <= '0;
    else late_high_r <= i_wake_ack & (late_high_r | (late_ack_r & ~o_wake_req));
  end

  // wake handshake phases on the views
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_wake_check
    assert property (!o_wake_req[c] && i_core_line[c] && !core_awake_view[c] && !wake_ack_view[c]
        |=> o_wake_req[c]);
    assert property (!o_wake_req[c] && !(i_core_line[c] && !core_awake_view[c] && !wake_ack_view[c])
        |=> !o_wake_req[c]);
    assert property (o_wake_req[c] && !wake_ack_view[c] |=> o_wake_req[c]);
    assert property (o_wake_req[c] && wake_ack_view[c] |=> !o_wake_req[c]);

    // release counted from the pin, and no gap in the open handshake
    assert property (o_wake_req[c] && $rose(i_wake_ack[c]) |-> ##[1:4] !o_wake_req[c]);
    // the view that ended the request is the one of the edge before the fall
    assert property ($fell(o_wake_req[c]) |-> $past(wake_ack_view[c]));

    // power controller side, on the pins
    assert property ($rose(i_wake_ack[c]) |-> o_wake_req[c] || late_ack_r[c])
    else $error("wake acknowledge of core %0d rose without a request", c);
    assert property ($fell(i_wake_ack[c]) |-> !o_wake_req[c] || late_high_r[c])
    else $error("wake acknowledge of core %0d fell before its request", c);
  end

  // an open request keeps o_qactive high, and none is open at an acceptance
  assert property (o_wake_req != '0 |-> o_qactive);
  assert property ($fell(o_qacceptn) |-> o_wake_req == '0 && $past(o_wake_req) == '0);
  assert property (state_r == Q_DECIDE && handshake_open |=> o_qdeny);

  // a sleeping core with a line keeps o_qactive high by its pin and its view
  assert property ((i_core_line & ~i_core_awake) != '0 |-> o_qactive);
  assert property ((i_core_line & ~core_awake_view) != '0 |-> o_qactive);

  // q-channel answers, counted from the pin and from the view
  assert property (state_r == Q_RUN && $fell(i_qreqn) |-> ##3 o_hold);
  assert property (state_r == Q_RUN && $fell(i_qreqn) |-> ##[1:6] (!o_qacceptn || o_qdeny));
  assert property (state_r == Q_RUN && !qreqn_view |-> ##[1:4] (!o_qacceptn || o_qdeny));
  assert property (state_r == Q_STOPPED && $rose(i_qreqn) |-> ##[1:4] o_qacceptn);
  assert property (state_r == Q_DENIED && $rose(i_qreqn) |-> ##[1:4] !o_qdeny);
  assert property (!(!o_qacceptn && o_qdeny));
  assert property (state_r == Q_HOLD || state_r == Q_DECIDE |-> !qreqn_view && !i_qreqn)
  else $error("q-channel request withdrawn before its answer");

  // acceptance only when quiet in both held cycles, which take no transfer
  assert property (state_r == Q_HOLD && (!i_idle || i_bus_active || sleeping_line || handshake_open)
      |-> ##2 o_qacceptn);
  assert property (state_r == Q_DECIDE && (!i_idle || i_bus_active || sleeping_line || handshake_open)
      |=> o_qacceptn);
  assert property (o_qacceptn ##1 !o_qacceptn |-> $past(o_hold) && $past(o_hold, 2));
  assert property (!o_qacceptn |-> o_hold);
  assert property (!qreqn_view && !o_qdeny |=> o_hold || o_qdeny);

  // deny and exit
  assert property (o_qdeny && !qreqn_view |=> o_qdeny);
  assert property (o_qdeny && qreqn_view |=> !o_qdeny);
  assert property (o_qdeny |-> !o_hold);
  assert property (!o_qacceptn && !qreqn_view |=> !o_qacceptn);
  assert property (!o_qacceptn && qreqn_view |=> o_qacceptn && !o_hold);

  // the fill comes once for each quiescence, at the edge that ends it
  assert property (o_fill |-> !o_qacceptn ##1 o_qacceptn);
  assert property (!o_qacceptn ##1 o_qacceptn |-> $past(o_fill));
`endif

endmodule
