module bc_remap
  import bc_pkg::*;
#(
    parameter int NUM_CORES = 128,
    parameter int FILES_PER_CORE = 4,
    parameter int NUM_BANKS = 8,
    localparam int NUM_FILES = NUM_CORES * FILES_PER_CORE,
    localparam int FILES_PER_BANK = NUM_FILES / NUM_BANKS,
    localparam int INDEX_W = (NUM_FILES > 1) ? $clog2(NUM_FILES) : 1,
    localparam int BANK_BITS = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [SLOT_W-1:0] i_lookup_slot,
    output logic [FILE_W-1:0] o_lookup_file,
    input  logic [SLOT_W-1:0] i_wired_lookup_slot,
    output logic [FILE_W-1:0] o_wired_lookup_file,

    input  logic                      i_cfg_valid,
    input  cfg_req_t                  i_cfg_req,
    output logic                      o_cfg_done,
    output logic     [APB_DATA_W-1:0] o_cfg_rdata,
    output logic                      o_cfg_error,

    output logic o_reg_hold,
    input  logic i_reg_drained,

    output logic [FILES_PER_BANK-1:0] o_freeze          [NUM_BANKS],
    input  logic                      i_freeze_quiet    [NUM_BANKS],
    output logic                      o_slot_write_valid[NUM_BANKS],
    output logic [       LOCAL_W-1:0] o_slot_write_file [NUM_BANKS],
    output logic [        SLOT_W-1:0] o_slot_write_slot [NUM_BANKS],

    output logic o_busy
);

  localparam int CORE_SLOT_BITS = $clog2(FILES_PER_CORE);

  typedef enum logic [2:0] {
    SWAP_IDLE,
    SWAP_LOOKUP,
    SWAP_FREEZE,
    SWAP_DRAIN,
    SWAP_WRITE_FIRST,
    SWAP_WRITE_SECOND
  } swap_state_e;

  function automatic logic guest_slot(input logic [SLOT_W-1:0] slot);
    logic guest;
    guest = 1'b0;
    for (int b = 0; b < CORE_SLOT_BITS; b++) guest |= slot[b];
    return guest && 32'(slot) < NUM_FILES;
  endfunction

  if (FILES_PER_CORE != 1 << CORE_SLOT_BITS) begin : g_core_slots
    $error("FILES_PER_CORE must be a power of two");
  end

  logic [FILE_W-1:0] slot_file_r[NUM_FILES];

  swap_state_e state_r;
  swap_state_e state_nxt;
  logic [SLOT_W-1:0] first_slot_r;
  logic [SLOT_W-1:0] second_slot_r;
  logic cfg_done_r;
  logic [APB_DATA_W-1:0] cfg_rdata_r;
  logic cfg_error_r;
  logic [FILE_W-1:0] first_file_r;
  logic [FILE_W-1:0] second_file_r;
  logic [FILES_PER_BANK-1:0] freeze_r[NUM_BANKS];
  logic drain_seen_r;
  logic drain_done_r;

  // slot lookups
  // The map is read as an AND-OR of decoded slots. An if chain over the
  // entries came out of synthesis as a priority chain 512 gates deep.
  always_comb begin
    o_lookup_file = '0;
    o_wired_lookup_file = '0;
    for (int s = 0; s < NUM_FILES; s++) begin
      o_lookup_file |= slot_file_r[s] & {FILE_W{i_lookup_slot == SLOT_W'(s)}};
      o_wired_lookup_file |= slot_file_r[s] & {FILE_W{i_wired_lookup_slot == SLOT_W'(s)}};
    end
  end

  // configuration request
  logic cfg_valid_r;
  cfg_req_t cfg_req_r;
  logic cfg_is_swap;
  logic [SLOT_W-1:0] cfg_first;
  logic [SLOT_W-1:0] cfg_second;
  logic first_guest;
  logic second_guest;
  logic swap_refused;
  logic swap_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_valid_r <= 1'b0;
    else cfg_valid_r <= i_cfg_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_cfg_valid) cfg_req_r <= i_cfg_req;
  end

  assign cfg_is_swap = cfg_req_r.addr == CFG_SWAP;
  assign cfg_first = cfg_req_r.wdata[SWAP_FIRST_LSB+:SLOT_W];
  assign cfg_second = cfg_req_r.wdata[SWAP_SECOND_LSB+:SLOT_W];
  assign first_guest = guest_slot(cfg_first);
  assign second_guest = guest_slot(cfg_second);
  assign swap_refused = state_r != SWAP_IDLE || !first_guest || !second_guest
      || cfg_first == cfg_second;
  assign swap_accept = cfg_valid_r && cfg_req_r.write && cfg_is_swap && !swap_refused;

  // One read port of the map serves SLOT_FILE reads and the two file lookups
  // of a swap. They never meet, because the APB transfer of the swap is still
  // open during the second lookup.
  logic [SLOT_W-1:0] read_slot;
  logic [FILE_W-1:0] read_file;

  always_comb begin
    if (state_r == SWAP_LOOKUP) read_slot = second_slot_r;
    else if (cfg_is_swap) read_slot = cfg_first;
    else read_slot = SLOT_W'(cfg_req_r.addr[CFG_WINDOW_W-2:2]);
  end

  always_comb begin
    read_file = '0;
    for (int s = 0; s < NUM_FILES; s++) begin
      read_file |= slot_file_r[s] & {FILE_W{read_slot == SLOT_W'(s)}};
    end
  end

  // response
  logic [APB_DATA_W-1:0] swap_read;

  always_comb begin
    swap_read = '0;
    swap_read[SWAP_FIRST_LSB+:SLOT_W] = first_slot_r;
    swap_read[SWAP_SECOND_LSB+:SLOT_W] = second_slot_r;
    swap_read[SWAP_BUSY_BIT] = o_busy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_done_r  <= 1'b0;
      cfg_rdata_r <= '0;
      cfg_error_r <= 1'b0;
    end else begin
      cfg_done_r  <= cfg_valid_r;
      cfg_rdata_r <= '0;
      cfg_error_r <= 1'b0;
      if (cfg_valid_r && !cfg_req_r.write) begin
        cfg_rdata_r <= cfg_is_swap ? swap_read : APB_DATA_W'(read_file);
      end
      if (cfg_valid_r && cfg_req_r.write && cfg_is_swap) cfg_error_r <= swap_refused;
    end
  end

  assign o_cfg_done  = cfg_done_r;
  assign o_cfg_rdata = cfg_rdata_r;
  assign o_cfg_error = cfg_error_r;

  // swap sequence
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SWAP_IDLE: if (swap_accept) state_nxt = SWAP_LOOKUP;
      SWAP_LOOKUP: state_nxt = SWAP_FREEZE;
      SWAP_FREEZE: state_nxt = SWAP_DRAIN;
      SWAP_DRAIN: if (drain_done_r) state_nxt = SWAP_WRITE_FIRST;
      SWAP_WRITE_FIRST: state_nxt = SWAP_WRITE_SECOND;
      SWAP_WRITE_SECOND: state_nxt = SWAP_IDLE;
      default: state_nxt = SWAP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SWAP_IDLE;
      first_slot_r <= '0;
      second_slot_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (swap_accept) begin
        first_slot_r  <= cfg_first;
        second_slot_r <= cfg_second;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_file_r  <= '0;
      second_file_r <= '0;
    end else begin
      if (swap_accept) first_file_r <= read_file;
      if (state_r == SWAP_LOOKUP) second_file_r <= read_file;
    end
  end

  // The busy flags rise two cycles after the done pulse, which is the cycle
  // after PREADY, so an address taken with the SWAP transfer still sees the
  // old map.
  assign o_busy = state_r == SWAP_DRAIN || state_r == SWAP_WRITE_FIRST
      || state_r == SWAP_WRITE_SECOND;
  assign o_reg_hold = o_busy;

  // freeze of both files
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        freeze_r[b] <= '0;
      end else if (state_r == SWAP_FREEZE) begin
        for (int f = 0; f < FILES_PER_BANK; f++) begin
          freeze_r[b][f] <= file_of(BANK_W'(b), LOCAL_W'(f), BANK_BITS) == first_file_r ||
              file_of(BANK_W'(b), LOCAL_W'(f), BANK_BITS) == second_file_r;
        end
      end else if (state_r == SWAP_WRITE_SECOND) begin
        freeze_r[b] <= '0;
      end
    end
  end

  assign o_freeze = freeze_r;

  // Quiet is taken from the second frozen cycle on and registered once, so a
  // slice that reports it one cycle late still cannot let an event through.
  // Once true it stays true, because the port takes no address and frozen
  // files launch no event.
  logic quiet;

  always_comb begin
    quiet = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) quiet &= i_freeze_quiet[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_seen_r <= 1'b0;
      drain_done_r <= 1'b0;
    end else begin
      drain_seen_r <= state_r == SWAP_DRAIN;
      drain_done_r <= state_r == SWAP_DRAIN && drain_seen_r && i_reg_drained && quiet;
    end
  end

  // map and slot fields
  logic [FILE_W-1:0] write_file;
  logic [SLOT_W-1:0] write_slot;
  logic write_valid;

  assign write_valid = state_r == SWAP_WRITE_FIRST || state_r == SWAP_WRITE_SECOND;
  assign write_file  = state_r == SWAP_WRITE_FIRST ? first_file_r : second_file_r;
  assign write_slot  = state_r == SWAP_WRITE_FIRST ? second_slot_r : first_slot_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_slot_write_valid[b] = write_valid && file_bank(write_file, BANK_BITS) == BANK_W'(b);
      o_slot_write_file[b]  = file_local(write_file, BANK_BITS);
      o_slot_write_slot[b]  = write_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_FILES; s++) begin
      if (!i_rst_n) begin
        slot_file_r[s] <= FILE_W'(s);
      end else if (state_r == SWAP_WRITE_FIRST) begin
        if (first_slot_r == SLOT_W'(s)) slot_file_r[s] <= second_file_r;
        if (second_slot_r == SLOT_W'(s)) slot_file_r[s] <= first_file_r;
      end
    end
  end

  logic unused_request;
  assign unused_request = ^{cfg_req_r.addr, cfg_req_r.wdata};

`ifndef SYNTHESIS
  // file-to-slot map kept for the checks only
  logic [SLOT_W-1:0] file_slot_r[NUM_FILES];

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FILES; f++) begin
      if (!i_rst_n) begin
        file_slot_r[f] <= SLOT_W'(f);
      end else if (state_r == SWAP_WRITE_FIRST) begin
        if (first_file_r == FILE_W'(f)) file_slot_r[f] <= second_slot_r;
        if (second_file_r == FILE_W'(f)) file_slot_r[f] <= first_slot_r;
      end
    end
  end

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

  // the maps are inverse permutations and host slots never move
  for (genvar s = 0; s < NUM_FILES; s++) begin : g_map_check
    assert property (32'(slot_file_r[s]) < NUM_FILES && 32'(file_slot_r[s]) < NUM_FILES);
    assert property (file_slot_r[slot_file_r[s][INDEX_W-1:0]] == SLOT_W'(s));
    if (s % FILES_PER_CORE == 0) begin : g_host
      assert property (slot_file_r[s] == FILE_W'(s));
    end
  end

  // the slot fields follow the map
  assert property (state_r == SWAP_WRITE_SECOND |-> file_slot_r[first_file_r[INDEX_W-1:0]]
                   == second_slot_r && file_slot_r[second_file_r[INDEX_W-1:0]] == first_slot_r);
  assert property (state_r == SWAP_WRITE_FIRST |=> slot_file_r[first_slot_r[INDEX_W-1:0]]
                   == second_file_r && slot_file_r[second_slot_r[INDEX_W-1:0]] == first_file_r);

  // an accepted swap names two guest slots, and its files are found in them
  assert property (swap_accept |-> guest_slot(
      cfg_first
  ) && guest_slot(
      cfg_second
  ) && cfg_first != cfg_second);
  assert property (swap_accept |=> first_file_r == slot_file_r[first_slot_r[INDEX_W-1:0]]);
  assert property (state_r == SWAP_LOOKUP |=> second_file_r
                   == slot_file_r[second_slot_r[INDEX_W-1:0]]);

  // the register port stays held until the map is swapped and the fields are written
  assert property (state_r inside {SWAP_DRAIN, SWAP_WRITE_FIRST, SWAP_WRITE_SECOND} |-> o_reg_hold);
  assert property (state_r == SWAP_IDLE && !swap_accept |=> !o_reg_hold);
  assert property (state_r == SWAP_DRAIN && drain_done_r |-> i_reg_drained);

  // the freeze covers both files from the drain until both fields are written
  logic first_frozen;
  logic second_frozen;
  logic write_frozen;
  logic same_bank;

  always_comb begin
    first_frozen  = 1'b0;
    second_frozen = 1'b0;
    write_frozen  = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int f = 0; f < FILES_PER_BANK; f++) begin
        if (file_of(BANK_W'(b), LOCAL_W'(f), BANK_BITS) == first_file_r)
          first_frozen = freeze_r[b][f];
        if (file_of(BANK_W'(b), LOCAL_W'(f), BANK_BITS) == second_file_r) begin
          second_frozen = freeze_r[b][f];
        end
        if (o_slot_write_valid[b] && o_slot_write_file[b] == LOCAL_W'(f)) begin
          write_frozen = freeze_r[b][f];
        end
      end
    end
  end

  assign same_bank = file_bank(first_file_r, BANK_BITS) == file_bank(second_file_r, BANK_BITS);

  assert property (o_busy |-> first_frozen && second_frozen);
  assert property (write_valid |-> write_frozen);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_freeze_check
    assert property (state_r == SWAP_IDLE |-> freeze_r[b] == '0);
    assert property ($countones(freeze_r[b]) <= 2);
  end

  // responses
  assert property (cfg_valid_r |-> !i_cfg_valid);
  assert property (!cfg_done_r |-> cfg_rdata_r == '0 && !cfg_error_r);

  cover property (state_r == SWAP_WRITE_SECOND && same_bank);
  cover property (state_r == SWAP_DRAIN && !i_reg_drained ##1 state_r == SWAP_DRAIN);
`endif

endmodule
