module bc_top
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WIRED = 256,
    parameter int NUM_CORE_SETS = 16,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE
) (
    input logic i_clk,
    input logic i_rst_n,

    // doorbell port
    input  logic [   AXI_ID_W-1:0] i_db_awid,
    input  logic [ AXI_ADDR_W-1:0] i_db_awaddr,
    input  logic [            7:0] i_db_awlen,
    input  logic [            2:0] i_db_awsize,
    input  logic [            1:0] i_db_awburst,
    input  logic [DEVICE_ID_W-1:0] i_db_awuser,
    input  logic                   i_db_awvalid,
    output logic                   o_db_awready,
    input  logic [ AXI_DATA_W-1:0] i_db_wdata,
    input  logic [ AXI_STRB_W-1:0] i_db_wstrb,
    input  logic                   i_db_wlast,
    input  logic                   i_db_wvalid,
    output logic                   o_db_wready,
    output logic [   AXI_ID_W-1:0] o_db_bid,
    output logic [            1:0] o_db_bresp,
    output logic                   o_db_bvalid,
    input  logic                   i_db_bready,
    input  logic [   AXI_ID_W-1:0] i_db_arid,
    input  logic [ AXI_ADDR_W-1:0] i_db_araddr,
    input  logic [            7:0] i_db_arlen,
    input  logic [            2:0] i_db_arsize,
    input  logic [            1:0] i_db_arburst,
    input  logic                   i_db_arvalid,
    output logic                   o_db_arready,
    output logic [   AXI_ID_W-1:0] o_db_rid,
    output logic [ AXI_DATA_W-1:0] o_db_rdata,
    output logic [            1:0] o_db_rresp,
    output logic                   o_db_rlast,
    output logic                   o_db_rvalid,
    input  logic                   i_db_rready,

    // remote doorbell port
    input  logic [   AXI_ID_W-1:0] i_rd_awid,
    input  logic [ AXI_ADDR_W-1:0] i_rd_awaddr,
    input  logic [            7:0] i_rd_awlen,
    input  logic [            2:0] i_rd_awsize,
    input  logic [            1:0] i_rd_awburst,
    input  logic [DEVICE_ID_W-1:0] i_rd_awuser,
    input  logic                   i_rd_awvalid,
    output logic                   o_rd_awready,
    input  logic [ AXI_DATA_W-1:0] i_rd_wdata,
    input  logic [ AXI_STRB_W-1:0] i_rd_wstrb,
    input  logic                   i_rd_wlast,
    input  logic                   i_rd_wvalid,
    output logic                   o_rd_wready,
    output logic [   AXI_ID_W-1:0] o_rd_bid,
    output logic [            1:0] o_rd_bresp,
    output logic                   o_rd_bvalid,
    input  logic                   i_rd_bready,
    input  logic [   AXI_ID_W-1:0] i_rd_arid,
    input  logic [ AXI_ADDR_W-1:0] i_rd_araddr,
    input  logic [            7:0] i_rd_arlen,
    input  logic [            2:0] i_rd_arsize,
    input  logic [            1:0] i_rd_arburst,
    input  logic                   i_rd_arvalid,
    output logic                   o_rd_arready,
    output logic [   AXI_ID_W-1:0] o_rd_rid,
    output logic [ AXI_DATA_W-1:0] o_rd_rdata,
    output logic [            1:0] o_rd_rresp,
    output logic                   o_rd_rlast,
    output logic                   o_rd_rvalid,
    input  logic                   i_rd_rready,

    // register port
    input  logic [  AXI_ID_W-1:0] i_rg_awid,
    input  logic [AXI_ADDR_W-1:0] i_rg_awaddr,
    input  logic [           7:0] i_rg_awlen,
    input  logic [           2:0] i_rg_awsize,
    input  logic [           1:0] i_rg_awburst,
    input  logic                  i_rg_awvalid,
    output logic                  o_rg_awready,
    input  logic [AXI_DATA_W-1:0] i_rg_wdata,
    input  logic [AXI_STRB_W-1:0] i_rg_wstrb,
    input  logic                  i_rg_wlast,
    input  logic                  i_rg_wvalid,
    output logic                  o_rg_wready,
    output logic [  AXI_ID_W-1:0] o_rg_bid,
    output logic [           1:0] o_rg_bresp,
    output logic                  o_rg_bvalid,
    input  logic                  i_rg_bready,
    input  logic [  AXI_ID_W-1:0] i_rg_arid,
    input  logic [AXI_ADDR_W-1:0] i_rg_araddr,
    input  logic [           7:0] i_rg_arlen,
    input  logic [           2:0] i_rg_arsize,
    input  logic [           1:0] i_rg_arburst,
    input  logic                  i_rg_arvalid,
    output logic                  o_rg_arready,
    output logic [  AXI_ID_W-1:0] o_rg_rid,
    output logic [AXI_DATA_W-1:0] o_rg_rdata,
    output logic [           1:0] o_rg_rresp,
    output logic                  o_rg_rlast,
    output logic                  o_rg_rvalid,
    input  logic                  i_rg_rready,

    // configuration
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // wired sources and lines
    input  logic [NUM_WIRED-1:0] i_wired,
    output logic [NUM_FILES-1:0] o_irq,

    // wake and quiescence
    output logic [NUM_CORES-1:0] o_wake_req,
    input  logic [NUM_CORES-1:0] i_wake_ack,
    input  logic [NUM_CORES-1:0] i_core_awake,
    input  logic                 i_qreqn,
    output logic                 o_qacceptn,
    output logic                 o_qdeny,
    output logic                 o_qactive,

    output logic o_err_irq
);

  localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS;
  localparam int NUM_SOURCES = 4;
  localparam int SOURCE_DOORBELL = 0;
  localparam int SOURCE_REMOTE = 1;
  localparam int SOURCE_REGISTER = 2;
  localparam int SOURCE_WIRED = 3;

  // source requests
  logic                             req_valid         [NUM_SOURCES];
  bank_req_t                        req               [NUM_SOURCES];
  logic                             req_ready         [NUM_SOURCES];

  // bank queue pushes
  logic                             push_valid        [  NUM_BANKS];
  bank_op_t                         push_op           [  NUM_BANKS];
  logic                             push_ready        [  NUM_BANKS];

  // per-bank status
  logic                             bank_resp_valid   [  NUM_BANKS];
  bank_resp_t                       bank_resp         [  NUM_BANKS];
  logic                             ecc_valid         [  NUM_BANKS];
  ecc_event_t                       ecc               [  NUM_BANKS];
  logic                             inject_valid      [  NUM_BANKS];
  logic                             inject_taken      [  NUM_BANKS];
  logic                             bank_init_done    [  NUM_BANKS];
  logic                             bank_gated        [  NUM_BANKS];
  logic                             sram_read         [  NUM_BANKS];
  logic                             sram_write        [  NUM_BANKS];
  logic                             line_valid        [  NUM_BANKS];
  line_event_t                      line              [  NUM_BANKS];
  logic                             queue_empty       [  NUM_BANKS];
  logic                             select_busy       [  NUM_BANKS];
  logic                             bank_busy         [  NUM_BANKS];
  logic                             reg_pending       [  NUM_BANKS];
  logic                             line_unsent       [  NUM_BANKS];
  logic                             timer_open        [  NUM_BANKS];
  logic        [FILES_PER_BANK-1:0] freeze            [  NUM_BANKS];
  logic                             freeze_quiet      [  NUM_BANKS];
  logic                             slot_write_valid  [  NUM_BANKS];
  logic        [       LOCAL_W-1:0] slot_write_file   [  NUM_BANKS];
  logic        [        SLOT_W-1:0] slot_write_slot   [  NUM_BANKS];
  logic                             mod_cfg_valid     [  NUM_BANKS];
  logic                             mod_cfg_done      [  NUM_BANKS];
  logic        [    APB_DATA_W-1:0] mod_cfg_rdata     [  NUM_BANKS];
  logic                             mod_cfg_error     [  NUM_BANKS];
  ecc_inject_t                      inject;
  logic        [  IDLE_LIMIT_W-1:0] idle_limit;

  logic                             init_done;
  logic                             db_drop;
  logic                             db_error;
  logic                             db_busy;
  logic                             reg_error;
  logic                             reg_busy;
  logic        [        SLOT_W-1:0] lookup_slot;
  logic        [        FILE_W-1:0] lookup_file;
  logic                             complete_valid;
  logic        [        FILE_W-1:0] complete_file;
  logic        [          ID_W-1:0] complete_id;
  logic                             reg_drained;
  logic                             reg_hold;
  logic                             swap_busy;
  logic                             power_hold;
  logic                             mod_tick;
  cfg_req_t                         cfg_req;
  logic                             remap_cfg_valid;
  logic                             remap_cfg_done;
  logic        [    APB_DATA_W-1:0] remap_cfg_rdata;
  logic                             remap_cfg_error;
  logic                             steer_cfg_valid;
  logic                             steer_cfg_done;
  logic        [    APB_DATA_W-1:0] steer_cfg_rdata;
  logic                             steer_cfg_error;
  logic                             gate_cfg_valid;
  logic                             gate_cfg_done;
  logic        [    APB_DATA_W-1:0] gate_cfg_rdata;
  logic                             gate_cfg_error;
  logic                             steer_valid;
  wired_msg_t                       steer_msg;
  logic                             steer_ready;
  logic                             steered_valid;
  wired_msg_t                       steered_msg;
  logic                             steered_ready;
  logic        [        SLOT_W-1:0] wired_lookup_slot;
  logic        [        FILE_W-1:0] wired_lookup_file;
  logic                             wired_drop;
  logic                             gateway_idle;
  logic                             gateway_active;
  logic                             steering_idle;
  logic        [     NUM_CORES-1:0] core_line;
  logic        [     NUM_CORES-1:0] core_awake_view;
  logic                             block_idle;
  logic                             block_active;
  logic                             bus_active;
  logic                             reg_pending_any;

  // initialization
  always_comb begin
    init_done = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      init_done &= bank_init_done[b];
    end
  end

  // remote doorbell port
  logic                                 remote_drop;
  logic                                 remote_error;
  logic                                 remote_port_busy;
  logic                                 remote_set_busy;
  logic         [        NUM_FILES-1:0] remote_en;
  logic                                 remote_en_write;
  logic         [REMOTE_EN_INDEX_W-1:0] remote_en_index;
  logic         [       APB_DATA_W-1:0] remote_en_wdata;

  // rate limiting
  logic                                 rate_tick;
  logic                                 limit_fill;
  logic                                 db_throttle;
  logic                                 remote_throttle;
  logic         [     NUM_LIMITERS-1:0] db_throttled;
  logic         [     NUM_LIMITERS-1:0] remote_throttled;
  limit_write_t                         db_limit_write;
  limit_write_t                         remote_limit_write;
  logic         [        LIMITER_W-1:0] limit_read_index;
  limit_read_t                          db_limit_read;
  limit_read_t                          remote_limit_read;

  // ports
  bc_doorbell_port #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_doorbell_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_awid            (i_db_awid),
      .i_awaddr          (i_db_awaddr),
      .i_awlen           (i_db_awlen),
      .i_awsize          (i_db_awsize),
      .i_awburst         (i_db_awburst),
      .i_awuser          (i_db_awuser),
      .i_awvalid         (i_db_awvalid),
      .o_awready         (o_db_awready),
      .i_wdata           (i_db_wdata),
      .i_wstrb           (i_db_wstrb),
      .i_wlast           (i_db_wlast),
      .i_wvalid          (i_db_wvalid),
      .o_wready          (o_db_wready),
      .o_bid             (o_db_bid),
      .o_bresp           (o_db_bresp),
      .o_bvalid          (o_db_bvalid),
      .i_bready          (i_db_bready),
      .i_arid            (i_db_arid),
      .i_araddr          (i_db_araddr),
      .i_arlen           (i_db_arlen),
      .i_arsize          (i_db_arsize),
      .i_arburst         (i_db_arburst),
      .i_arvalid         (i_db_arvalid),
      .o_arready         (o_db_arready),
      .o_rid             (o_db_rid),
      .o_rdata           (o_db_rdata),
      .o_rresp           (o_db_rresp),
      .o_rlast           (o_db_rlast),
      .o_rvalid          (o_db_rvalid),
      .i_rready          (i_db_rready),
      .i_enable          (init_done && !power_hold),
      .o_req_valid       (req_valid[SOURCE_DOORBELL]),
      .o_req             (req[SOURCE_DOORBELL]),
      .i_req_ready       (req_ready[SOURCE_DOORBELL]),
      .o_drop            (db_drop),
      .o_error           (db_error),
      .o_throttle        (db_throttle),
      .o_busy            (db_busy),
      .i_limit_tick      (rate_tick),
      .i_limit_fill      (limit_fill),
      .i_limit_write     (db_limit_write),
      .i_limit_read_index(limit_read_index),
      .o_limit_read      (db_limit_read),
      .o_throttled       (db_throttled),
      .i_remote_en_index ('0),
      .i_remote_en_write (1'b0),
      .i_remote_en_wdata ('0),
      .o_remote_en       (),
      .o_remote_busy     ()
  );

  bc_doorbell_port #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .REMOTE        (1'b1)
  ) u_remote_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_awid            (i_rd_awid),
      .i_awaddr          (i_rd_awaddr),
      .i_awlen           (i_rd_awlen),
      .i_awsize          (i_rd_awsize),
      .i_awburst         (i_rd_awburst),
      .i_awuser          (i_rd_awuser),
      .i_awvalid         (i_rd_awvalid),
      .o_awready         (o_rd_awready),
      .i_wdata           (i_rd_wdata),
      .i_wstrb           (i_rd_wstrb),
      .i_wlast           (i_rd_wlast),
      .i_wvalid          (i_rd_wvalid),
      .o_wready          (o_rd_wready),
      .o_bid             (o_rd_bid),
      .o_bresp           (o_rd_bresp),
      .o_bvalid          (o_rd_bvalid),
      .i_bready          (i_rd_bready),
      .i_arid            (i_rd_arid),
      .i_araddr          (i_rd_araddr),
      .i_arlen           (i_rd_arlen),
      .i_arsize          (i_rd_arsize),
      .i_arburst         (i_rd_arburst),
      .i_arvalid         (i_rd_arvalid),
      .o_arready         (o_rd_arready),
      .o_rid             (o_rd_rid),
      .o_rdata           (o_rd_rdata),
      .o_rresp           (o_rd_rresp),
      .o_rlast           (o_rd_rlast),
      .o_rvalid          (o_rd_rvalid),
      .i_rready          (i_rd_rready),
      .i_enable          (init_done && !power_hold),
      .o_req_valid       (req_valid[SOURCE_REMOTE]),
      .o_req             (req[SOURCE_REMOTE]),
      .i_req_ready       (req_ready[SOURCE_REMOTE]),
      .o_drop            (remote_drop),
      .o_error           (remote_error),
      .o_throttle        (remote_throttle),
      .o_busy            (remote_port_busy),
      .i_limit_tick      (rate_tick),
      .i_limit_fill      (limit_fill),
      .i_limit_write     (remote_limit_write),
      .i_limit_read_index(limit_read_index),
      .o_limit_read      (remote_limit_read),
      .o_throttled       (remote_throttled),
      .i_remote_en_index (remote_en_index),
      .i_remote_en_write (remote_en_write),
      .i_remote_en_wdata (remote_en_wdata),
      .o_remote_en       (remote_en),
      .o_remote_busy     (remote_set_busy)
  );

  bc_reg_port #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS)
  ) u_reg_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_awid          (i_rg_awid),
      .i_awaddr        (i_rg_awaddr),
      .i_awlen         (i_rg_awlen),
      .i_awsize        (i_rg_awsize),
      .i_awburst       (i_rg_awburst),
      .i_awvalid       (i_rg_awvalid),
      .o_awready       (o_rg_awready),
      .i_wdata         (i_rg_wdata),
      .i_wstrb         (i_rg_wstrb),
      .i_wlast         (i_rg_wlast),
      .i_wvalid        (i_rg_wvalid),
      .o_wready        (o_rg_wready),
      .o_bid           (o_rg_bid),
      .o_bresp         (o_rg_bresp),
      .o_bvalid        (o_rg_bvalid),
      .i_bready        (i_rg_bready),
      .i_arid          (i_rg_arid),
      .i_araddr        (i_rg_araddr),
      .i_arlen         (i_rg_arlen),
      .i_arsize        (i_rg_arsize),
      .i_arburst       (i_rg_arburst),
      .i_arvalid       (i_rg_arvalid),
      .o_arready       (o_rg_arready),
      .o_rid           (o_rg_rid),
      .o_rdata         (o_rg_rdata),
      .o_rresp         (o_rg_rresp),
      .o_rlast         (o_rg_rlast),
      .o_rvalid        (o_rg_rvalid),
      .i_rready        (i_rg_rready),
      .i_enable        (init_done && !power_hold),
      .i_hold          (reg_hold),
      .o_drained       (reg_drained),
      .o_lookup_slot   (lookup_slot),
      .i_lookup_file   (lookup_file),
      .o_req_valid     (req_valid[SOURCE_REGISTER]),
      .o_req           (req[SOURCE_REGISTER]),
      .i_req_ready     (req_ready[SOURCE_REGISTER]),
      .i_resp_valid    (bank_resp_valid),
      .i_resp          (bank_resp),
      .o_complete_valid(complete_valid),
      .o_complete_file (complete_file),
      .o_complete_id   (complete_id),
      .o_error         (reg_error),
      .o_busy          (reg_busy)
  );

  // wired sources
  bc_gateway #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_IDS       (NUM_IDS),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WIRED     (NUM_WIRED),
      .NUM_CORE_SETS (NUM_CORE_SETS)
  ) u_gateway (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wired         (i_wired),
      .i_cfg_valid     (gate_cfg_valid),
      .i_cfg_req       (cfg_req),
      .o_cfg_done      (gate_cfg_done),
      .o_cfg_rdata     (gate_cfg_rdata),
      .o_cfg_error     (gate_cfg_error),
      .o_steer_valid   (steer_valid),
      .o_steer_msg     (steer_msg),
      .i_steer_ready   (steer_ready),
      .i_steered_valid (steered_valid),
      .i_steered_msg   (steered_msg),
      .o_steered_ready (steered_ready),
      .o_lookup_slot   (wired_lookup_slot),
      .i_lookup_file   (wired_lookup_file),
      .o_req_valid     (req_valid[SOURCE_WIRED]),
      .o_req           (req[SOURCE_WIRED]),
      .i_req_ready     (req_ready[SOURCE_WIRED]),
      .i_complete_valid(complete_valid),
      .i_complete_file (complete_file),
      .i_complete_id   (complete_id),
      .o_drop          (wired_drop),
      .o_idle          (gateway_idle),
      .o_active        (gateway_active)
  );

  bc_steering #(
      .NUM_CORES    (NUM_CORES),
      .NUM_CORE_SETS(NUM_CORE_SETS)
  ) u_steering (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_valid  (steer_cfg_valid),
      .i_cfg_req    (cfg_req),
      .o_cfg_done   (steer_cfg_done),
      .o_cfg_rdata  (steer_cfg_rdata),
      .o_cfg_error  (steer_cfg_error),
      .i_valid      (steer_valid),
      .i_msg        (steer_msg),
      .o_ready      (steer_ready),
      .o_valid      (steered_valid),
      .o_msg        (steered_msg),
      .i_ready      (steered_ready),
      .i_core_awake (core_awake_view),
      .i_core_waking(o_wake_req | core_line),
      .o_idle       (steering_idle)
  );

  bc_remap #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_BANKS     (NUM_BANKS)
  ) u_remap (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lookup_slot      (lookup_slot),
      .o_lookup_file      (lookup_file),
      .i_wired_lookup_slot(wired_lookup_slot),
      .o_wired_lookup_file(wired_lookup_file),
      .i_cfg_valid        (remap_cfg_valid),
      .i_cfg_req          (cfg_req),
      .o_cfg_done         (remap_cfg_done),
      .o_cfg_rdata        (remap_cfg_rdata),
      .o_cfg_error        (remap_cfg_error),
      .o_reg_hold         (reg_hold),
      .i_reg_drained      (reg_drained && !reg_pending_any),
      .o_freeze           (freeze),
      .i_freeze_quiet     (freeze_quiet),
      .o_slot_write_valid (slot_write_valid),
      .o_slot_write_file  (slot_write_file),
      .o_slot_write_slot  (slot_write_slot),
      .o_busy             (swap_busy)
  );

  bc_bank_router #(
      .NUM_SOURCES(NUM_SOURCES),
      .NUM_BANKS  (NUM_BANKS)
  ) u_bank_router (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (req_valid),
      .i_req       (req),
      .o_req_ready (req_ready),
      .o_push_valid(push_valid),
      .o_push_op   (push_op),
      .i_push_ready(push_ready)
  );

  // bank slices
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bc_bank_slice #(
        .BANK          (b),
        .NUM_CORES     (NUM_CORES),
        .FILES_PER_CORE(FILES_PER_CORE),
        .NUM_IDS       (NUM_IDS),
        .NUM_BANKS     (NUM_BANKS)
    ) u_slice (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_push_valid      (push_valid[b]),
        .i_push_op         (push_op[b]),
        .o_push_ready      (push_ready[b]),
        .o_queue_empty     (queue_empty[b]),
        .o_reg_pending     (reg_pending[b]),
        .o_resp_valid      (bank_resp_valid[b]),
        .o_resp            (bank_resp[b]),
        .o_ecc_valid       (ecc_valid[b]),
        .o_ecc             (ecc[b]),
        .i_inject_valid    (inject_valid[b]),
        .i_inject          (inject),
        .o_inject_taken    (inject_taken[b]),
        .o_init_done       (bank_init_done[b]),
        .i_idle_limit      (idle_limit),
        .o_gated           (bank_gated[b]),
        .o_sram_read       (sram_read[b]),
        .o_sram_write      (sram_write[b]),
        .o_bank_busy       (bank_busy[b]),
        .o_select_busy     (select_busy[b]),
        .o_line_valid      (line_valid[b]),
        .o_line            (line[b]),
        .i_slot_write_valid(slot_write_valid[b]),
        .i_slot_write_file (slot_write_file[b]),
        .i_slot_write_slot (slot_write_slot[b]),
        .i_mod_tick        (mod_tick),
        .i_freeze          (freeze[b]),
        .o_freeze_quiet    (freeze_quiet[b]),
        .o_unsent          (line_unsent[b]),
        .o_timer_open      (timer_open[b]),
        .i_cfg_valid       (mod_cfg_valid[b]),
        .i_cfg_req         (cfg_req),
        .o_cfg_done        (mod_cfg_done[b]),
        .o_cfg_rdata       (mod_cfg_rdata[b]),
        .o_cfg_error       (mod_cfg_error[b])
    );
  end

  bc_line_router #(
      .NUM_CORES     (NUM_CORES),
      .FILES_PER_CORE(FILES_PER_CORE),
      .NUM_BANKS     (NUM_BANKS)
  ) u_line_router (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line_valid(line_valid),
      .i_line      (line),
      .o_irq       (o_irq),
      .o_core_line (core_line)
  );

  bc_apb_cfg #(
      .NUM_BANKS    (NUM_BANKS),
      .NUM_FILES    (NUM_FILES),
      .NUM_WIRED    (NUM_WIRED),
      .NUM_CORE_SETS(NUM_CORE_SETS)
  ) u_apb_cfg (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_apb_psel),
      .i_penable           (i_apb_penable),
      .i_pwrite            (i_apb_pwrite),
      .i_paddr             (i_apb_paddr),
      .i_pwdata            (i_apb_pwdata),
      .i_pstrb             (i_apb_pstrb),
      .i_pprot             (i_apb_pprot),
      .o_prdata            (o_apb_prdata),
      .o_pready            (o_apb_pready),
      .o_pslverr           (o_apb_pslverr),
      .i_ecc_valid         (ecc_valid),
      .i_ecc               (ecc),
      .o_inject_valid      (inject_valid),
      .o_inject            (inject),
      .i_inject_taken      (inject_taken),
      .i_init_done         (init_done),
      .i_db_drop           (db_drop),
      .i_db_error          (db_error),
      .i_reg_error         (reg_error),
      .i_sram_read         (sram_read),
      .i_sram_write        (sram_write),
      .i_bank_gated        (bank_gated),
      .o_idle_limit        (idle_limit),
      .o_err_irq           (o_err_irq),
      .i_wired_drop        (wired_drop),
      .i_swap_busy         (swap_busy),
      .i_hold              (power_hold),
      .o_mod_tick          (mod_tick),
      .i_remote_drop       (remote_drop),
      .i_remote_error      (remote_error),
      .i_remote_busy       (remote_set_busy),
      .i_remote_en         (remote_en),
      .o_remote_en_write   (remote_en_write),
      .o_remote_en_index   (remote_en_index),
      .o_remote_en_wdata   (remote_en_wdata),
      .o_rate_tick         (rate_tick),
      .i_db_throttle       (db_throttle),
      .i_remote_throttle   (remote_throttle),
      .i_db_throttled      (db_throttled),
      .i_remote_throttled  (remote_throttled),
      .o_db_limit_write    (db_limit_write),
      .o_remote_limit_write(remote_limit_write),
      .o_limit_read_index  (limit_read_index),
      .i_db_limit_read     (db_limit_read),
      .i_remote_limit_read (remote_limit_read),
      .o_cfg_req           (cfg_req),
      .o_mod_cfg_valid     (mod_cfg_valid),
      .i_mod_cfg_done      (mod_cfg_done),
      .i_mod_cfg_rdata     (mod_cfg_rdata),
      .i_mod_cfg_error     (mod_cfg_error),
      .o_remap_cfg_valid   (remap_cfg_valid),
      .i_remap_cfg_done    (remap_cfg_done),
      .i_remap_cfg_rdata   (remap_cfg_rdata),
      .i_remap_cfg_error   (remap_cfg_error),
      .o_steer_cfg_valid   (steer_cfg_valid),
      .i_steer_cfg_done    (steer_cfg_done),
      .i_steer_cfg_rdata   (steer_cfg_rdata),
      .i_steer_cfg_error   (steer_cfg_error),
      .o_gate_cfg_valid    (gate_cfg_valid),
      .i_gate_cfg_done     (gate_cfg_done),
      .i_gate_cfg_rdata    (gate_cfg_rdata),
      .i_gate_cfg_error    (gate_cfg_error)
  );

  // quiescence conditions
  always_comb begin
    reg_pending_any = 1'b0;
    block_idle = !db_busy && !remote_port_busy && !reg_busy && !swap_busy && gateway_idle
        && steering_idle && !i_apb_psel;
    block_active = swap_busy || gateway_active;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reg_pending_any |= reg_pending[b];
      block_idle &= queue_empty[b] && !bank_busy[b] && !select_busy[b] && !line_unsent[b]
          && !timer_open[b];
      block_active |= line_unsent[b];
    end
  end

  assign bus_active = i_db_awvalid || i_db_wvalid || i_db_arvalid || i_rd_awvalid
      || i_rd_wvalid || i_rd_arvalid || i_rg_awvalid
      || i_rg_wvalid || i_rg_arvalid || i_apb_psel;

  bc_power #(
      .NUM_CORES(NUM_CORES)
  ) u_power (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bus_active(bus_active),
      .i_active    (block_active),
      .i_idle      (block_idle),
      .i_core_line (core_line),
      .o_hold      (power_hold),
      .i_wake_ack  (i_wake_ack),
      .i_core_awake(i_core_awake),
      .o_core_awake(core_awake_view),
      .o_wake_req  (o_wake_req),
      .i_qreqn     (i_qreqn),
      .o_qacceptn  (o_qacceptn),
      .o_qdeny     (o_qdeny),
      .o_qactive   (o_qactive),
      .o_fill      (limit_fill)
  );

endmodule
