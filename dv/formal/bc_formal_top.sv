module bc_formal_top
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 1,
    parameter int FILES_PER_CORE = 2,
    parameter int NUM_IDS = 64,
    parameter int NUM_BANKS = 2,
    parameter int NUM_WIRED = 2,
    parameter int NUM_CORE_SETS = 1,
    parameter int RESET_CYCLES = 2,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE
) (
    // synchronous inputs, sampled by the harness only after a rising edge
    input logic [  AXI_ID_W-1:0] db_awid,
    input logic [AXI_ADDR_W-1:0] db_awaddr,
    input logic [           7:0] db_awlen,
    input logic [           2:0] db_awsize,
    input logic [           1:0] db_awburst,
    input logic                  db_awvalid,
    input logic [AXI_DATA_W-1:0] db_wdata,
    input logic [AXI_STRB_W-1:0] db_wstrb,
    input logic                  db_wlast,
    input logic                  db_wvalid,
    input logic                  db_bready,
    input logic [  AXI_ID_W-1:0] db_arid,
    input logic [AXI_ADDR_W-1:0] db_araddr,
    input logic [           7:0] db_arlen,
    input logic [           2:0] db_arsize,
    input logic [           1:0] db_arburst,
    input logic                  db_arvalid,
    input logic                  db_rready,
    input logic [  AXI_ID_W-1:0] rg_awid,
    input logic [AXI_ADDR_W-1:0] rg_awaddr,
    input logic [           7:0] rg_awlen,
    input logic [           2:0] rg_awsize,
    input logic [           1:0] rg_awburst,
    input logic                  rg_awvalid,
    input logic [AXI_DATA_W-1:0] rg_wdata,
    input logic [AXI_STRB_W-1:0] rg_wstrb,
    input logic                  rg_wlast,
    input logic                  rg_wvalid,
    input logic                  rg_bready,
    input logic [  AXI_ID_W-1:0] rg_arid,
    input logic [AXI_ADDR_W-1:0] rg_araddr,
    input logic [           7:0] rg_arlen,
    input logic [           2:0] rg_arsize,
    input logic [           1:0] rg_arburst,
    input logic                  rg_arvalid,
    input logic                  rg_rready,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic [           2:0] apb_pprot,
    input logic [ NUM_CORES-1:0] wake_ack,
    input logic [ NUM_CORES-1:0] core_awake,
    input logic                  qreqn,

    // asynchronous inputs, free in every step
    input logic [NUM_WIRED-1:0] wired,

    // watched file and identity, constant, and the pick of a watched reply
    input logic [FILE_W-1:0] free_file,
    input logic [  ID_W-1:0] free_id,
    input logic              free_pick
);

  // clock and reset
  // Every step of the solver is half a clock period. The clock rises in odd
  // steps, and the synchronous inputs may change only in those steps.
  localparam int SYNC_W = $bits({db_awid, db_awaddr, db_awlen, db_awsize, db_awburst, db_awvalid,
      db_wdata, db_wstrb, db_wlast, db_wvalid, db_bready, db_arid, db_araddr, db_arlen, db_arsize,
      db_arburst, db_arvalid, db_rready, rg_awid, rg_awaddr, rg_awlen, rg_awsize, rg_awburst,
      rg_awvalid, rg_wdata, rg_wstrb, rg_wlast, rg_wvalid, rg_bready, rg_arid, rg_araddr, rg_arlen,
      rg_arsize, rg_arburst, rg_arvalid, rg_rready, apb_psel, apb_penable, apb_pwrite, apb_paddr,
      apb_pwdata, apb_pstrb, apb_pprot, wake_ack, core_awake, qreqn});
  localparam int FREE_W = FILE_W + ID_W;
  localparam int STEP_W = 512;

  logic clk;
  logic started;
  logic [3:0] cycle_r;
  logic rst_n;
  logic [SYNC_W-1:0] sync_now;
  logic [SYNC_W-1:0] sync_last;
  logic [FREE_W-1:0] free_last;
  logic [STEP_W-1:0] step_last;

  assign sync_now = {db_awid, db_awaddr, db_awlen, db_awsize, db_awburst, db_awvalid, db_wdata,
      db_wstrb, db_wlast, db_wvalid, db_bready, db_arid, db_araddr, db_arlen, db_arsize, db_arburst,
      db_arvalid, db_rready, rg_awid, rg_awaddr, rg_awlen, rg_awsize, rg_awburst, rg_awvalid,
      rg_wdata, rg_wstrb, rg_wlast, rg_wvalid, rg_bready, rg_arid, rg_araddr, rg_arlen, rg_arsize,
      rg_arburst, rg_arvalid, rg_rready, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata,
      apb_pstrb, apb_pprot, wake_ack, core_awake, qreqn};

  bc_formal_step u_step (
      .now    (STEP_W'({free_file, free_id, sync_now})),
      .last   (step_last),
      .clk    (clk),
      .started(started)
  );

  assign sync_last = step_last[SYNC_W-1:0];
  assign free_last = step_last[SYNC_W+:FREE_W];

  always_comb begin
    if (started && !clk) assume (sync_now == sync_last);
    if (started) assume ({free_file, free_id} == free_last);
  end

  // reset for the first cycles, then never again
  always_ff @(posedge clk) begin
    if (!started) cycle_r <= '0;
    else if (cycle_r != '1) cycle_r <= cycle_r + 1'b1;
  end

  assign rst_n = started && cycle_r >= 4'(RESET_CYCLES);

  // design
  logic                  o_db_awready;
  logic                  o_db_wready;
  logic [  AXI_ID_W-1:0] o_db_bid;
  logic [           1:0] o_db_bresp;
  logic                  o_db_bvalid;
  logic                  o_db_arready;
  logic [  AXI_ID_W-1:0] o_db_rid;
  logic [AXI_DATA_W-1:0] o_db_rdata;
  logic [           1:0] o_db_rresp;
  logic                  o_db_rlast;
  logic                  o_db_rvalid;
  logic                  o_rg_awready;
  logic                  o_rg_wready;
  logic [  AXI_ID_W-1:0] o_rg_bid;
  logic [           1:0] o_rg_bresp;
  logic                  o_rg_bvalid;
  logic                  o_rg_arready;
  logic [  AXI_ID_W-1:0] o_rg_rid;
  logic [AXI_DATA_W-1:0] o_rg_rdata;
  logic [           1:0] o_rg_rresp;
  logic                  o_rg_rlast;
  logic                  o_rg_rvalid;
  logic [APB_DATA_W-1:0] o_apb_prdata;
  logic                  o_apb_pready;
  logic                  o_apb_pslverr;
  logic [ NUM_FILES-1:0] o_irq;
  logic [ NUM_CORES-1:0] o_wake_req;
  logic                  o_qacceptn;
  logic                  o_qdeny;
  logic                  o_qactive;
  logic                  o_err_irq;

  bc_top #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WIRED     (NUM_WIRED),
      .NUM_CORE_SETS (NUM_CORE_SETS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_db_awid    (db_awid),
      .i_db_awaddr  (db_awaddr),
      .i_db_awlen   (db_awlen),
      .i_db_awsize  (db_awsize),
      .i_db_awburst (db_awburst),
      .i_db_awvalid (db_awvalid),
      .o_db_awready (o_db_awready),
      .i_db_wdata   (db_wdata),
      .i_db_wstrb   (db_wstrb),
      .i_db_wlast   (db_wlast),
      .i_db_wvalid  (db_wvalid),
      .o_db_wready  (o_db_wready),
      .o_db_bid     (o_db_bid),
      .o_db_bresp   (o_db_bresp),
      .o_db_bvalid  (o_db_bvalid),
      .i_db_bready  (db_bready),
      .i_db_arid    (db_arid),
      .i_db_araddr  (db_araddr),
      .i_db_arlen   (db_arlen),
      .i_db_arsize  (db_arsize),
      .i_db_arburst (db_arburst),
      .i_db_arvalid (db_arvalid),
      .o_db_arready (o_db_arready),
      .o_db_rid     (o_db_rid),
      .o_db_rdata   (o_db_rdata),
      .o_db_rresp   (o_db_rresp),
      .o_db_rlast   (o_db_rlast),
      .o_db_rvalid  (o_db_rvalid),
      .i_db_rready  (db_rready),
      .i_rg_awid    (rg_awid),
      .i_rg_awaddr  (rg_awaddr),
      .i_rg_awlen   (rg_awlen),
      .i_rg_awsize  (rg_awsize),
      .i_rg_awburst (rg_awburst),
      .i_rg_awvalid (rg_awvalid),
      .o_rg_awready (o_rg_awready),
      .i_rg_wdata   (rg_wdata),
      .i_rg_wstrb   (rg_wstrb),
      .i_rg_wlast   (rg_wlast),
      .i_rg_wvalid  (rg_wvalid),
      .o_rg_wready  (o_rg_wready),
      .o_rg_bid     (o_rg_bid),
      .o_rg_bresp   (o_rg_bresp),
      .o_rg_bvalid  (o_rg_bvalid),
      .i_rg_bready  (rg_bready),
      .i_rg_arid    (rg_arid),
      .i_rg_araddr  (rg_araddr),
      .i_rg_arlen   (rg_arlen),
      .i_rg_arsize  (rg_arsize),
      .i_rg_arburst (rg_arburst),
      .i_rg_arvalid (rg_arvalid),
      .o_rg_arready (o_rg_arready),
      .o_rg_rid     (o_rg_rid),
      .o_rg_rdata   (o_rg_rdata),
      .o_rg_rresp   (o_rg_rresp),
      .o_rg_rlast   (o_rg_rlast),
      .o_rg_rvalid  (o_rg_rvalid),
      .i_rg_rready  (rg_rready),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .i_wired      (wired),
      .o_irq        (o_irq),
      .o_wake_req   (o_wake_req),
      .i_wake_ack   (wake_ack),
      .i_core_awake (core_awake),
      .i_qreqn      (qreqn),
      .o_qacceptn   (o_qacceptn),
      .o_qdeny      (o_qdeny),
      .o_qactive    (o_qactive),
      .o_err_irq    (o_err_irq)
  );

  // checker, connected into the design
  bc_proof_checker #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_proof_checker (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .push_valid     (dut.push_valid),
      .push_op        (dut.push_op),
      .push_ready     (dut.push_ready),
      .queue_empty    (dut.queue_empty),
      .bank_resp_valid(dut.bank_resp_valid),
      .bank_resp      (dut.bank_resp),
      .i_apb_psel     (apb_psel),
      .i_apb_penable  (apb_penable),
      .i_apb_pwrite   (apb_pwrite),
      .i_apb_paddr    (apb_paddr),
      .i_apb_pwdata   (apb_pwdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq),
      .i_free_file    (free_file),
      .i_free_id      (free_id),
      .i_free_pick    (free_pick)
  );

  // master rules, sampled at each rising edge
  logic db_aw_wait_r = 1'b0;
  logic db_w_wait_r = 1'b0;
  logic db_ar_wait_r = 1'b0;
  logic rg_aw_wait_r = 1'b0;
  logic rg_w_wait_r = 1'b0;
  logic rg_ar_wait_r = 1'b0;
  logic apb_open_r = 1'b0;
  logic qreqn_r = 1'b1;
  logic qacceptn_r = 1'b1;
  logic qdeny_r = 1'b0;
  logic [NUM_CORES-1:0] wake_ack_r = '0;
  logic [NUM_CORES-1:0] wake_req_r = '0;
  logic [$bits({db_awid, db_awaddr, db_awlen, db_awsize, db_awburst})-1:0] db_aw_r;
  logic [$bits({db_wdata, db_wstrb, db_wlast})-1:0] db_w_r;
  logic [$bits({db_arid, db_araddr, db_arlen, db_arsize, db_arburst})-1:0] db_ar_r;
  logic [$bits({rg_awid, rg_awaddr, rg_awlen, rg_awsize, rg_awburst})-1:0] rg_aw_r;
  logic [$bits({rg_wdata, rg_wstrb, rg_wlast})-1:0] rg_w_r;
  logic [$bits({rg_arid, rg_araddr, rg_arlen, rg_arsize, rg_arburst})-1:0] rg_ar_r;
  logic [$bits({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot})-1:0] apb_r;

  always_ff @(posedge clk) begin
    db_aw_wait_r <= rst_n && db_awvalid && !o_db_awready;
    db_w_wait_r  <= rst_n && db_wvalid && !o_db_wready;
    db_ar_wait_r <= rst_n && db_arvalid && !o_db_arready;
    rg_aw_wait_r <= rst_n && rg_awvalid && !o_rg_awready;
    rg_w_wait_r  <= rst_n && rg_wvalid && !o_rg_wready;
    rg_ar_wait_r <= rst_n && rg_arvalid && !o_rg_arready;
    apb_open_r   <= rst_n && apb_psel && !(apb_penable && o_apb_pready);
    db_aw_r      <= {db_awid, db_awaddr, db_awlen, db_awsize, db_awburst};
    db_w_r       <= {db_wdata, db_wstrb, db_wlast};
    db_ar_r      <= {db_arid, db_araddr, db_arlen, db_arsize, db_arburst};
    rg_aw_r      <= {rg_awid, rg_awaddr, rg_awlen, rg_awsize, rg_awburst};
    rg_w_r       <= {rg_wdata, rg_wstrb, rg_wlast};
    rg_ar_r      <= {rg_arid, rg_araddr, rg_arlen, rg_arsize, rg_arburst};
    apb_r        <= {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot};
    qreqn_r      <= qreqn;
    qacceptn_r   <= o_qacceptn;
    qdeny_r      <= o_qdeny;
    wake_ack_r   <= wake_ack;
    wake_req_r   <= o_wake_req;
  end

  always_comb begin
    // valid low in reset, then held with its payload until taken
    if (!rst_n) begin
      assume (!db_awvalid && !db_wvalid && !db_arvalid);
      assume (!rg_awvalid && !rg_wvalid && !rg_arvalid);
      assume (!apb_psel);
      assume (qreqn);
    end
    if (db_aw_wait_r) assume (db_awvalid && {db_awid, db_awaddr, db_awlen, db_awsize, db_awburst}
        == db_aw_r);
    if (db_w_wait_r) assume (db_wvalid && {db_wdata, db_wstrb, db_wlast} == db_w_r);
    if (db_ar_wait_r) assume (db_arvalid && {db_arid, db_araddr, db_arlen, db_arsize, db_arburst}
        == db_ar_r);
    if (rg_aw_wait_r) assume (rg_awvalid && {rg_awid, rg_awaddr, rg_awlen, rg_awsize, rg_awburst}
        == rg_aw_r);
    if (rg_w_wait_r) assume (rg_wvalid && {rg_wdata, rg_wstrb, rg_wlast} == rg_w_r);
    if (rg_ar_wait_r) assume (rg_arvalid && {rg_arid, rg_araddr, rg_arlen, rg_arsize, rg_arburst}
        == rg_ar_r);

    // APB: a setup phase, then an access phase held until ready
    if (apb_open_r) begin
      assume (apb_psel && apb_penable);
      assume ({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} == apb_r);
    end else begin
      assume (!apb_penable);
    end

    // Q-Channel: a request falls only when running and rises only once answered
    if (qreqn_r && !qreqn) assume (qacceptn_r && !qdeny_r);
    if (!qreqn_r && qreqn) assume (!qacceptn_r || qdeny_r);

    // wake: the acknowledge rises only on a request and falls only after it
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!wake_ack_r[c] && wake_ack[c]) assume (wake_req_r[c]);
      if (wake_ack_r[c] && !wake_ack[c]) assume (!wake_req_r[c]);
    end
  end

`ifdef PROOF_COVER
  always_comb begin
    reset_done : cover (rst_n);
    clock_high : cover (clk);
    third_cycle : cover (cycle_r == 4'd3);
    ports_ready : cover (rst_n && o_db_awready);
    rg_read : cover (rst_n && o_rg_rvalid);
  end
`endif

endmodule
