module bc_bank_router
  import bc_pkg::*;
#(
    parameter int NUM_BANKS   = bc_pkg::NUM_BANKS,
    parameter int NUM_SOURCES = 4
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_req_valid [NUM_SOURCES],
    input  bank_req_t i_req       [NUM_SOURCES],
    output logic      o_req_ready [NUM_SOURCES],
    output logic      o_push_valid[  NUM_BANKS],
    output bank_op_t  o_push_op   [  NUM_BANKS],
    input  logic      i_push_ready[  NUM_BANKS]
);

  localparam int SOURCE_W = $clog2(NUM_SOURCES);

  logic [NUM_SOURCES-1:0] request[NUM_BANKS];
  logic [NUM_SOURCES-1:0] grant[NUM_BANKS];
  logic [NUM_SOURCES-1:0] select[NUM_BANKS];
  logic [SOURCE_W-1:0] pointer_r[NUM_BANKS];

  // requests per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        request[b][s] = i_req_valid[s] && i_req[s].bank == BANK_W'(b);
      end
    end
  end

  // round robin from the pointer, nearest step wins
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      select[b] = '0;
      for (int step = NUM_SOURCES - 1; step >= 0; step--) begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (request[b][s] && (s == int'(pointer_r[b]) + step
              || s + NUM_SOURCES == int'(pointer_r[b]) + step)) begin
            select[b] = '0;
            select[b][s] = 1'b1;
          end
        end
      end

      o_push_valid[b] = |request[b];
      grant[b] = i_push_ready[b] ? select[b] : '0;
      o_push_op[b] = i_req[0].op;
      for (int s = 1; s < NUM_SOURCES; s++) begin
        if (select[b][s]) o_push_op[b] = i_req[s].op;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_req_ready[s] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (grant[b][s]) o_req_ready[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        pointer_r[b] <= '0;
      end else begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (grant[b][s]) pointer_r[b] <= s == NUM_SOURCES - 1 ? '0 : SOURCE_W'(s + 1);
        end
      end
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

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    assert property ($onehot0(grant[b]))
    else $error("bank %0d granted twice", b);

    assert property (|grant[b] |-> o_push_valid[b] && i_push_ready[b])
    else $error("bank %0d granted without a push", b);

    assert property (int'(pointer_r[b]) < NUM_SOURCES)
    else $error("bank %0d pointer out of range", b);

    // other sources taken while one waits, at most once each
    for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_wait
      logic [NUM_SOURCES-1:0] passed_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !request[b][s] || grant[b][s]) passed_r <= '0;
        else passed_r <= passed_r | grant[b];
      end

      assert property (request[b][s] && !grant[b][s] |-> (grant[b] & passed_r) == '0)
      else $error("bank %0d took another source twice while source %0d waited", b, s);
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_check
    bank_req_t request_q;
    logic waiting_q;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        request_q <= '0;
        waiting_q <= 1'b0;
      end else begin
        request_q <= i_req[s];
        waiting_q <= i_req_valid[s] && !o_req_ready[s];
      end
    end

    assert property (i_req_valid[s] |-> int'(i_req[s].bank) < NUM_BANKS)
    else $error("source %0d requests a missing bank", s);

    assert property (o_req_ready[s] |-> i_req_valid[s])
    else $error("source %0d ready without a request", s);

    assert property (waiting_q |-> i_req_valid[s] && i_req[s] == request_q)
    else $error("source %0d dropped or changed a waiting request", s);
  end
`endif

endmodule
