module bc_formal_power #(
    parameter int NUM_CORES = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 bus_active,
    input logic                 active,
    input logic                 idle,
    input logic [NUM_CORES-1:0] core_line,
    input logic [NUM_CORES-1:0] wake_ack,
    input logic [NUM_CORES-1:0] core_awake,
    input logic                 qreqn
);

  localparam int REQUEST_BOUND = 6;
  localparam int EXIT_BOUND = 4;
  localparam int HOLD_FROM = 2;

  typedef enum logic [2:0] {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_UNDENY
  } q_phase_e;

  logic                 hold;
  logic [NUM_CORES-1:0] core_awake_view;
  logic [NUM_CORES-1:0] wake_req;
  logic                 qacceptn;
  logic                 qdeny;
  logic                 qactive;
  logic                 fill;

  bc_power #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bus_active(bus_active),
      .i_active    (active),
      .i_idle      (idle),
      .i_core_line (core_line),
      .o_hold      (hold),
      .i_wake_ack  (wake_ack),
      .i_core_awake(core_awake),
      .o_core_awake(core_awake_view),
      .o_wake_req  (wake_req),
      .i_qreqn     (qreqn),
      .o_qacceptn  (qacceptn),
      .o_qdeny     (qdeny),
      .o_qactive   (qactive),
      .o_fill      (fill)
  );

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  always_comb begin
    assume (rst_n == started_r);
  end

  // views of the asynchronous inputs, two edges behind their pins
  logic [NUM_CORES-1:0] ack_stage_r;
  logic [NUM_CORES-1:0] ack_view_r;
  logic [NUM_CORES-1:0] awake_stage_r;
  logic [NUM_CORES-1:0] awake_view_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_stage_r   <= '1;
      ack_view_r    <= '1;
      awake_stage_r <= '0;
      awake_view_r  <= '0;
    end else begin
      ack_stage_r   <= wake_ack;
      ack_view_r    <= ack_stage_r;
      awake_stage_r <= core_awake;
      awake_view_r  <= awake_stage_r;
    end
  end

  // quiet by the specification's list
  logic quiet;

  assign quiet = idle && !bus_active && wake_req == '0 && ack_view_r == '0
      && (core_line & ~awake_view_r) == '0;

  // q-channel as the clock controller sees it
  q_phase_e phase_r;
  logic [3:0] elapsed_r;
  logic live_r;
  logic qreqn_r;
  logic qacceptn_r;
  logic quiet_r;
  logic quiet_2_r;
  logic hold_r;
  logic hold_2_r;
  logic fill_r;
  q_phase_e phase_nxt;

  always_comb begin
    phase_nxt = phase_r;
    unique case (phase_r)
      Q_RUN: if (!qreqn) phase_nxt = Q_REQUEST;
      Q_REQUEST: begin
        if (!qacceptn) phase_nxt = Q_STOPPED;
        else if (qdeny) phase_nxt = Q_DENIED;
      end
      Q_STOPPED: if (qreqn) phase_nxt = Q_EXIT;
      Q_EXIT: if (qacceptn) phase_nxt = qreqn ? Q_RUN : Q_REQUEST;
      Q_DENIED: if (qreqn) phase_nxt = Q_UNDENY;
      Q_UNDENY: if (!qdeny) phase_nxt = qreqn ? Q_RUN : Q_REQUEST;
      default: phase_nxt = Q_RUN;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r    <= Q_RUN;
      elapsed_r  <= '0;
      live_r     <= 1'b0;
      qreqn_r    <= 1'b1;
      qacceptn_r <= 1'b1;
      quiet_r    <= 1'b0;
      quiet_2_r  <= 1'b0;
      hold_r     <= 1'b0;
      hold_2_r   <= 1'b0;
      fill_r     <= 1'b0;
    end else begin
      phase_r    <= phase_nxt;
      live_r     <= 1'b1;
      qreqn_r    <= qreqn;
      qacceptn_r <= qacceptn;
      quiet_r    <= quiet;
      quiet_2_r  <= quiet_r;
      hold_r     <= hold;
      hold_2_r   <= hold_r;
      fill_r     <= fill;
      if (phase_nxt != phase_r) elapsed_r <= '0;
      else if (elapsed_r != '1) elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // clock controller rules
  always_comb begin
    if (rst_n && live_r && qreqn_r && !qreqn) assume (qacceptn && !qdeny);
    if (rst_n && live_r && !qreqn_r && qreqn) assume (!qacceptn || qdeny);
  end

  // properties
  always_comb begin
    if (rst_n && live_r) begin
`ifdef PROOF_ACCEPT
      if (qacceptn_r && !qacceptn) assert (quiet_r && quiet_2_r && hold_r && hold_2_r);
`endif

`ifdef PROOF_ANSWER
      assert (qacceptn || !qdeny);
      if (phase_r == Q_RUN) assert (qacceptn && !qdeny);
      if (phase_r == Q_REQUEST && 32'(elapsed_r) >= REQUEST_BOUND) assert (!qacceptn || qdeny);
      if (phase_r == Q_STOPPED) assert (!qacceptn && !qdeny);
      if (phase_r == Q_EXIT) assert (!qdeny && (32'(elapsed_r) < EXIT_BOUND || qacceptn));
      if (phase_r == Q_DENIED) assert (qacceptn && qdeny);
      if (phase_r == Q_UNDENY) assert (qacceptn && (32'(elapsed_r) < EXIT_BOUND || !qdeny));

      // the rate limiter fill comes in the cycle whose ending edge raises qacceptn
      assert (fill_r == (!qacceptn_r && qacceptn));
      if (fill) assert (!qacceptn);
`endif

`ifdef PROOF_HOLD
      if ((phase_r == Q_REQUEST && 32'(elapsed_r) >= HOLD_FROM && !qdeny)
          || phase_r == Q_STOPPED || (phase_r == Q_EXIT && !qacceptn))
        assert (hold);
      if (phase_r == Q_RUN || phase_r == Q_DENIED || phase_r == Q_UNDENY
          || (phase_r == Q_REQUEST && 32'(elapsed_r) < HOLD_FROM))
        assert (!hold);
`endif
    end
  end

  logic unused;
  assign unused = ^{active, qactive, core_awake_view};

endmodule
