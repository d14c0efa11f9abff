`timescale 1ns / 1ps

module bc_reset_x_tb #(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    parameter int RESET_CYCLES = 1,
    parameter int AFTER_INIT_CYCLES = 32
);

  localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE;
  localparam int ROWS_PER_BANK = NUM_FILES * NUM_IDS / (64 * NUM_BANKS);
  localparam int INIT_CYCLES = ROWS_PER_BANK + 16;
  localparam int CHECKS = 32;

  logic                 i_clk;
  logic                 i_rst_n;

  // doorbell port
  logic [          7:0] i_db_awid;
  logic [         31:0] i_db_awaddr;
  logic [          7:0] i_db_awlen;
  logic [          2:0] i_db_awsize;
  logic [          1:0] i_db_awburst;
  logic [         15:0] i_db_awuser;
  logic                 i_db_awvalid;
  logic                 o_db_awready;
  logic [         63:0] i_db_wdata;
  logic [          7:0] i_db_wstrb;
  logic                 i_db_wlast;
  logic                 i_db_wvalid;
  logic                 o_db_wready;
  logic [          7:0] o_db_bid;
  logic [          1:0] o_db_bresp;
  logic                 o_db_bvalid;
  logic                 i_db_bready;
  logic [          7:0] i_db_arid;
  logic [         31:0] i_db_araddr;
  logic [          7:0] i_db_arlen;
  logic [          2:0] i_db_arsize;
  logic [          1:0] i_db_arburst;
  logic                 i_db_arvalid;
  logic                 o_db_arready;
  logic [          7:0] o_db_rid;
  logic [         63:0] o_db_rdata;
  logic [          1:0] o_db_rresp;
  logic                 o_db_rlast;
  logic                 o_db_rvalid;
  logic                 i_db_rready;

  // remote doorbell port
  logic [          7:0] i_rd_awid;
  logic [         31:0] i_rd_awaddr;
  logic [          7:0] i_rd_awlen;
  logic [          2:0] i_rd_awsize;
  logic [          1:0] i_rd_awburst;
  logic [         15:0] i_rd_awuser;
  logic                 i_rd_awvalid;
  logic                 o_rd_awready;
  logic [         63:0] i_rd_wdata;
  logic [          7:0] i_rd_wstrb;
  logic                 i_rd_wlast;
  logic                 i_rd_wvalid;
  logic                 o_rd_wready;
  logic [          7:0] o_rd_bid;
  logic [          1:0] o_rd_bresp;
  logic                 o_rd_bvalid;
  logic                 i_rd_bready;
  logic [          7:0] i_rd_arid;
  logic [         31:0] i_rd_araddr;
  logic [          7:0] i_rd_arlen;
  logic [          2:0] i_rd_arsize;
  logic [          1:0] i_rd_arburst;
  logic                 i_rd_arvalid;
  logic                 o_rd_arready;
  logic [          7:0] o_rd_rid;
  logic [         63:0] o_rd_rdata;
  logic [          1:0] o_rd_rresp;
  logic                 o_rd_rlast;
  logic                 o_rd_rvalid;
  logic                 i_rd_rready;

  // register port
  logic [          7:0] i_rg_awid;
  logic [         31:0] i_rg_awaddr;
  logic [          7:0] i_rg_awlen;
  logic [          2:0] i_rg_awsize;
  logic [          1:0] i_rg_awburst;
  logic                 i_rg_awvalid;
  logic                 o_rg_awready;
  logic [         63:0] i_rg_wdata;
  logic [          7:0] i_rg_wstrb;
  logic                 i_rg_wlast;
  logic                 i_rg_wvalid;
  logic                 o_rg_wready;
  logic [          7:0] o_rg_bid;
  logic [          1:0] o_rg_bresp;
  logic                 o_rg_bvalid;
  logic                 i_rg_bready;
  logic [          7:0] i_rg_arid;
  logic [         31:0] i_rg_araddr;
  logic [          7:0] i_rg_arlen;
  logic [          2:0] i_rg_arsize;
  logic [          1:0] i_rg_arburst;
  logic                 i_rg_arvalid;
  logic                 o_rg_arready;
  logic [          7:0] o_rg_rid;
  logic [         63:0] o_rg_rdata;
  logic [          1:0] o_rg_rresp;
  logic                 o_rg_rlast;
  logic                 o_rg_rvalid;
  logic                 i_rg_rready;

  // configuration port
  logic                 i_apb_psel;
  logic                 i_apb_penable;
  logic                 i_apb_pwrite;
  logic [         15:0] i_apb_paddr;
  logic [         31:0] i_apb_pwdata;
  logic [          3:0] i_apb_pstrb;
  logic [          2:0] i_apb_pprot;
  logic [         31:0] o_apb_prdata;
  logic                 o_apb_pready;
  logic                 o_apb_pslverr;

  // lines and power
  logic [NUM_WIRED-1:0] i_wired;
  logic [NUM_FILES-1:0] o_irq;
  logic [NUM_CORES-1:0] o_wake_req;
  logic [NUM_CORES-1:0] i_wake_ack;
  logic [NUM_CORES-1:0] i_core_awake;
  logic                 i_qreqn;
  logic                 o_qacceptn;
  logic                 o_qdeny;
  logic                 o_qactive;
  logic                 o_err_irq;

  bc_top u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_db_awid    (i_db_awid),
      .i_db_awaddr  (i_db_awaddr),
      .i_db_awlen   (i_db_awlen),
      .i_db_awsize  (i_db_awsize),
      .i_db_awburst (i_db_awburst),
      .i_db_awuser  (i_db_awuser),
      .i_db_awvalid (i_db_awvalid),
      .o_db_awready (o_db_awready),
      .i_db_wdata   (i_db_wdata),
      .i_db_wstrb   (i_db_wstrb),
      .i_db_wlast   (i_db_wlast),
      .i_db_wvalid  (i_db_wvalid),
      .o_db_wready  (o_db_wready),
      .o_db_bid     (o_db_bid),
      .o_db_bresp   (o_db_bresp),
      .o_db_bvalid  (o_db_bvalid),
      .i_db_bready  (i_db_bready),
      .i_db_arid    (i_db_arid),
      .i_db_araddr  (i_db_araddr),
      .i_db_arlen   (i_db_arlen),
      .i_db_arsize  (i_db_arsize),
      .i_db_arburst (i_db_arburst),
      .i_db_arvalid (i_db_arvalid),
      .o_db_arready (o_db_arready),
      .o_db_rid     (o_db_rid),
      .o_db_rdata   (o_db_rdata),
      .o_db_rresp   (o_db_rresp),
      .o_db_rlast   (o_db_rlast),
      .o_db_rvalid  (o_db_rvalid),
      .i_db_rready  (i_db_rready),
      .i_rd_awid    (i_rd_awid),
      .i_rd_awaddr  (i_rd_awaddr),
      .i_rd_awlen   (i_rd_awlen),
      .i_rd_awsize  (i_rd_awsize),
      .i_rd_awburst (i_rd_awburst),
      .i_rd_awuser  (i_rd_awuser),
      .i_rd_awvalid (i_rd_awvalid),
      .o_rd_awready (o_rd_awready),
      .i_rd_wdata   (i_rd_wdata),
      .i_rd_wstrb   (i_rd_wstrb),
      .i_rd_wlast   (i_rd_wlast),
      .i_rd_wvalid  (i_rd_wvalid),
      .o_rd_wready  (o_rd_wready),
      .o_rd_bid     (o_rd_bid),
      .o_rd_bresp   (o_rd_bresp),
      .o_rd_bvalid  (o_rd_bvalid),
      .i_rd_bready  (i_rd_bready),
      .i_rd_arid    (i_rd_arid),
      .i_rd_araddr  (i_rd_araddr),
      .i_rd_arlen   (i_rd_arlen),
      .i_rd_arsize  (i_rd_arsize),
      .i_rd_arburst (i_rd_arburst),
      .i_rd_arvalid (i_rd_arvalid),
      .o_rd_arready (o_rd_arready),
      .o_rd_rid     (o_rd_rid),
      .o_rd_rdata   (o_rd_rdata),
      .o_rd_rresp   (o_rd_rresp),
      .o_rd_rlast   (o_rd_rlast),
      .o_rd_rvalid  (o_rd_rvalid),
      .i_rd_rready  (i_rd_rready),
      .i_rg_awid    (i_rg_awid),
      .i_rg_awaddr  (i_rg_awaddr),
      .i_rg_awlen   (i_rg_awlen),
      .i_rg_awsize  (i_rg_awsize),
      .i_rg_awburst (i_rg_awburst),
      .i_rg_awvalid (i_rg_awvalid),
      .o_rg_awready (o_rg_awready),
      .i_rg_wdata   (i_rg_wdata),
      .i_rg_wstrb   (i_rg_wstrb),
      .i_rg_wlast   (i_rg_wlast),
      .i_rg_wvalid  (i_rg_wvalid),
      .o_rg_wready  (o_rg_wready),
      .o_rg_bid     (o_rg_bid),
      .o_rg_bresp   (o_rg_bresp),
      .o_rg_bvalid  (o_rg_bvalid),
      .i_rg_bready  (i_rg_bready),
      .i_rg_arid    (i_rg_arid),
      .i_rg_araddr  (i_rg_araddr),
      .i_rg_arlen   (i_rg_arlen),
      .i_rg_arsize  (i_rg_arsize),
      .i_rg_arburst (i_rg_arburst),
      .i_rg_arvalid (i_rg_arvalid),
      .o_rg_arready (o_rg_arready),
      .o_rg_rid     (o_rg_rid),
      .o_rg_rdata   (o_rg_rdata),
      .o_rg_rresp   (o_rg_rresp),
      .o_rg_rlast   (o_rg_rlast),
      .o_rg_rvalid  (o_rg_rvalid),
      .i_rg_rready  (i_rg_rready),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .i_wired      (i_wired),
      .o_irq        (o_irq),
      .o_wake_req   (o_wake_req),
      .i_wake_ack   (i_wake_ack),
      .i_core_awake (i_core_awake),
      .i_qreqn      (i_qreqn),
      .o_qacceptn   (o_qacceptn),
      .o_qdeny      (o_qdeny),
      .o_qactive    (o_qactive),
      .o_err_irq    (o_err_irq)
  );

  // control outputs under check
  string names[CHECKS] = '{
      "o_db_awready",
      "o_db_wready",
      "o_db_bvalid",
      "o_db_bresp",
      "o_db_arready",
      "o_db_rvalid",
      "o_db_rresp",
      "o_db_rlast",
      "o_rd_awready",
      "o_rd_wready",
      "o_rd_bvalid",
      "o_rd_bresp",
      "o_rd_arready",
      "o_rd_rvalid",
      "o_rd_rresp",
      "o_rd_rlast",
      "o_rg_awready",
      "o_rg_wready",
      "o_rg_bvalid",
      "o_rg_bresp",
      "o_rg_arready",
      "o_rg_rvalid",
      "o_rg_rresp",
      "o_rg_rlast",
      "o_apb_pready",
      "o_apb_pslverr",
      "o_irq",
      "o_wake_req",
      "o_qacceptn",
      "o_qdeny",
      "o_qactive",
      "o_err_irq"
  };
  logic [CHECKS-1:0] known;
  logic [CHECKS-1:0] missed;
  logic checking;
  int cycle;

  assign known = {
    !$isunknown(o_err_irq),
    !$isunknown(o_qactive),
    !$isunknown(o_qdeny),
    !$isunknown(o_qacceptn),
    !$isunknown(o_wake_req),
    !$isunknown(o_irq),
    !$isunknown(o_apb_pslverr),
    !$isunknown(o_apb_pready),
    !$isunknown(o_rg_rlast),
    !$isunknown(o_rg_rresp),
    !$isunknown(o_rg_rvalid),
    !$isunknown(o_rg_arready),
    !$isunknown(o_rg_bresp),
    !$isunknown(o_rg_bvalid),
    !$isunknown(o_rg_wready),
    !$isunknown(o_rg_awready),
    !$isunknown(o_rd_rlast),
    !$isunknown(o_rd_rresp),
    !$isunknown(o_rd_rvalid),
    !$isunknown(o_rd_arready),
    !$isunknown(o_rd_bresp),
    !$isunknown(o_rd_bvalid),
    !$isunknown(o_rd_wready),
    !$isunknown(o_rd_awready),
    !$isunknown(o_db_rlast),
    !$isunknown(o_db_rresp),
    !$isunknown(o_db_rvalid),
    !$isunknown(o_db_arready),
    !$isunknown(o_db_bresp),
    !$isunknown(o_db_bvalid),
    !$isunknown(o_db_wready),
    !$isunknown(o_db_awready)
  };

  // idle inputs
  initial begin
    i_clk = 1'b0;
    i_rst_n = 1'b0;
    {i_db_awid, i_db_awaddr, i_db_awlen, i_db_awsize, i_db_awburst} = '0;
    {i_db_awuser, i_db_awvalid} = '0;
    {i_db_wdata, i_db_wstrb, i_db_wlast, i_db_wvalid, i_db_bready} = '0;
    {i_db_arid, i_db_araddr, i_db_arlen, i_db_arsize, i_db_arburst, i_db_arvalid} = '0;
    i_db_rready = 1'b0;
    {i_rd_awid, i_rd_awaddr, i_rd_awlen, i_rd_awsize, i_rd_awburst} = '0;
    {i_rd_awuser, i_rd_awvalid} = '0;
    {i_rd_wdata, i_rd_wstrb, i_rd_wlast, i_rd_wvalid, i_rd_bready} = '0;
    {i_rd_arid, i_rd_araddr, i_rd_arlen, i_rd_arsize, i_rd_arburst, i_rd_arvalid} = '0;
    i_rd_rready = 1'b0;
    {i_rg_awid, i_rg_awaddr, i_rg_awlen, i_rg_awsize, i_rg_awburst, i_rg_awvalid} = '0;
    {i_rg_wdata, i_rg_wstrb, i_rg_wlast, i_rg_wvalid, i_rg_bready} = '0;
    {i_rg_arid, i_rg_araddr, i_rg_arlen, i_rg_arsize, i_rg_arburst, i_rg_arvalid} = '0;
    i_rg_rready = 1'b0;
    {i_apb_psel, i_apb_penable, i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb} = '0;
    i_apb_pprot = '0;
    i_wired = '0;
    i_wake_ack = '0;
    i_core_awake = '1;
    i_qreqn = 1'b1;
  end

  always #1.111 i_clk = !i_clk;

  // Outputs are checked from the first edge that samples the reset, because
  // they hold their reset values from then on.
  initial begin
    missed = '0;
    checking = 1'b0;
    cycle = 0;
    @(posedge i_clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (INIT_CYCLES + AFTER_INIT_CYCLES) @(posedge i_clk);
    checking = 1'b0;

    for (int i = 0; i < CHECKS; i++) begin
      $display("%s %s", missed[i] ? "FAIL" : "PASS", names[i]);
    end
    $display("%0d passed, %0d failed", CHECKS - $countones(missed), $countones(missed));
    $finish;
  end

  always @(negedge i_clk) begin
    if (checking) begin
      for (int i = 0; i < CHECKS; i++) begin
        assert (known[i])
        else begin
          if (!missed[i]) $error("%s is unknown in cycle %0d", names[i], cycle);
          missed[i] = 1'b1;
        end
      end
      cycle++;
    end
  end

endmodule
