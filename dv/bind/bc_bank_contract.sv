module bc_bank_contract
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_IDS = 1024,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int WORDS_PER_FILE = NUM_IDS / WORD_BITS
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       push_valid     [NUM_BANKS],
    input bank_op_t   push_op        [NUM_BANKS],
    input logic       push_ready     [NUM_BANKS],
    input logic       bank_resp_valid[NUM_BANKS],
    input bank_resp_t bank_resp      [NUM_BANKS],
    input logic       mod_cfg_valid  [NUM_BANKS],
    input cfg_req_t   cfg_req
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int TAGS = 2 ** TAG_W;

  // tags with a reply outstanding, per bank
  logic [TAGS-1:0] open_r  [NUM_BANKS];
  logic [TAGS-1:0] open_nxt[NUM_BANKS];
  logic            replies [NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      replies[b] = push_op[b].kind inside {OP_READ_PEND, OP_READ_EN, OP_TAKE_PEND, OP_CLAIM,
          OP_TOP, OP_REG_READ};
      open_nxt[b] = open_r[b];
      if (bank_resp_valid[b]) open_nxt[b][bank_resp[b].tag] = 1'b0;
      if (push_valid[b] && push_ready[b] && replies[b]) open_nxt[b][push_op[b].tag] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) open_r[b] <= '0;
      else open_r[b] <= open_nxt[b];
    end
  end

  // rules of the bank queue and of the configuration requests
  logic push_legal[NUM_BANKS];
  logic cfg_legal [NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      push_legal[b] = !push_valid[b] || (push_op[b].kind <= OP_REG_READ
          && 32'(push_op[b].local_file) < FILES_PER_BANK
          && 32'(push_op[b].word) < WORDS_PER_FILE
          && (push_op[b].kind != OP_SET || push_op[b].sets == SET_COUNT_W'(1))
          && !(replies[b] && open_r[b][push_op[b].tag]));
      cfg_legal[b] = !mod_cfg_valid[b]
          || (32'(cfg_req.addr[CFG_WINDOW_W-1:2]) < NUM_FILES
          && file_bank(cfg_req.addr[2+:FILE_W], BANK_BITS) == BANK_W'(b));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        assume (push_legal[b]);
        assume (cfg_legal[b]);
      end
    end
  end
`else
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

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    push_contract :
    assert property (push_legal[b])
    else $error("bank %0d queue push of kind %0d breaks its contract", b, push_op[b].kind);

    cfg_contract :
    assert property (cfg_legal[b])
    else $error("moderation request at %h sent to bank %0d", cfg_req.addr, b);
  end
`endif

endmodule

`ifndef FORMAL
bind bc_top bc_bank_contract #(
    .NUM_CORES     (NUM_CORES),
    .FILES_PER_CORE(FILES_PER_CORE),
    .NUM_IDS       (NUM_IDS),
    .NUM_BANKS     (NUM_BANKS)
) u_bank_contract (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .push_valid     (push_valid),
    .push_op        (push_op),
    .push_ready     (push_ready),
    .bank_resp_valid(bank_resp_valid),
    .bank_resp      (bank_resp),
    .mod_cfg_valid  (mod_cfg_valid),
    .cfg_req        (cfg_req)
);
`endif
