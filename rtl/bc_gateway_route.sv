module bc_gateway_route
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_WIRED = 256,
    parameter int NUM_CORE_SETS = 16,
    localparam int INDEX_W = (NUM_WIRED > 1) ? $clog2(NUM_WIRED) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_cfg_valid,
    input  cfg_req_t                  i_cfg_req,
    output logic                      o_cfg_done,
    output logic     [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                      o_cfg_error,

    output route_t                 o_route       [NUM_WIRED],
    output logic   [NUM_WIRED-1:0] o_write_source
);

  localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE;

  logic                   req_valid_r;
  cfg_req_t               req_r;
  logic     [INDEX_W-1:0] index;
  route_t                 written;
  route_t                 current;
  logic                   refused;
  logic                   accept_write;
  route_t                 route_r      [NUM_WIRED];

  function automatic logic [APB_DATA_W-1:0] route_word(input route_t entry);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[ROUTE_ENABLE_BIT] = entry.enable;
    word[ROUTE_LEVEL_BIT] = entry.level;
    word[ROUTE_INVERT_BIT] = entry.invert;
    word[ROUTE_STEER_BIT] = entry.steer;
    word[ROUTE_ID_LSB+:ID_W] = entry.id;
    if (entry.steer) begin
      word[ROUTE_SET_LSB+:CORE_SET_W] = entry.core_set;
      word[ROUTE_SLOT_LSB+:SLOT_IN_CORE_W] = entry.slot;
    end else begin
      word[ROUTE_FILE_LSB+:FILE_W] = entry.file;
    end
    return word;
  endfunction

  // access stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_valid_r <= 1'b0;
    else req_valid_r <= i_cfg_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_cfg_valid) req_r <= i_cfg_req;
  end

  assign index   = req_r.addr[2+:INDEX_W];
  assign current = route_r[index];

  // write decode and checks
  always_comb begin
    written = '0;
    written.enable = req_r.wdata[ROUTE_ENABLE_BIT];
    written.level = req_r.wdata[ROUTE_LEVEL_BIT];
    written.invert = req_r.wdata[ROUTE_INVERT_BIT];
    written.steer = req_r.wdata[ROUTE_STEER_BIT];
    written.id = req_r.wdata[ROUTE_ID_LSB+:ID_W];
    if (written.steer) begin
      written.core_set = req_r.wdata[ROUTE_SET_LSB+:CORE_SET_W];
      written.slot = req_r.wdata[ROUTE_SLOT_LSB+:SLOT_IN_CORE_W];
    end else begin
      written.file = req_r.wdata[ROUTE_FILE_LSB+:FILE_W];
    end

    refused = (written.enable && (written.id == '0 || 32'(written.id) >= NUM_IDS))
        || (!written.steer && 32'(written.file) >= NUM_FILES)
        || (written.steer && (32'(written.core_set) >= NUM_CORE_SETS
        || 32'(written.slot) >= FILES_PER_CORE));
  end

  assign accept_write = req_valid_r && req_r.write && !refused;

  always_comb begin
    o_write_source = '0;
    if (accept_write) o_write_source[index] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_WIRED; i++) route_r[i] <= '0;
    end else if (accept_write) begin
      route_r[index] <= written;
    end
  end

  assign o_route = route_r;

  // answer in the cycle after the request, while the table takes the write
  assign o_cfg_done = req_valid_r;
  assign o_cfg_rdata = req_valid_r && !req_r.write ? route_word(current) : '0;
  assign o_cfg_error = req_valid_r && req_r.write && refused;

  logic unused_addr;
  assign unused_addr = ^{req_r.addr[APB_ADDR_W-1:INDEX_W+2], req_r.addr[1:0]};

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

  assert property (req_valid_r |-> int'(index) < NUM_WIRED)
  else $error("route access beyond the table");

  assert property (i_cfg_valid |-> !req_valid_r)
  else $error("route access while another is open");

  for (genvar i = 0; i < NUM_WIRED; i++) begin : g_entry_check
    assert property (route_r[i].enable |-> route_r[i].id != '0 && 32'(route_r[i].id) < NUM_IDS)
    else $error("route %0d enabled with a bad identity", i);
  end
`endif

endmodule
