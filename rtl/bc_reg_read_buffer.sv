module bc_reg_read_buffer
  import bc_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    localparam int SLOTS = 1 << TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_alloc_valid,
    input  logic                i_alloc_done,
    input  logic [         1:0] i_alloc_resp,
    input  logic                i_alloc_last,
    input  logic [AXI_ID_W-1:0] i_alloc_id,
    output logic                o_alloc_ready,
    output logic [   TAG_W-1:0] o_alloc_tag,

    input logic       i_resp_valid[NUM_BANKS],
    input bank_resp_t i_resp      [NUM_BANKS],

    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready
);

  // slot state
  logic [SLOTS-1:0] done_r;
  logic [AXI_DATA_W-1:0] data_r[SLOTS];
  logic [1:0] resp_r[SLOTS];
  logic [SLOTS-1:0] last_r;
  logic [AXI_ID_W-1:0] id_r[SLOTS];

  logic [TAG_W-1:0] head_r;
  logic [TAG_W-1:0] tail_r;
  logic [TAG_W:0] count_r;

  logic r_take;
  logic [SLOTS-1:0] fill;
  logic [AXI_DATA_W-1:0] fill_data[SLOTS];

  assign r_take = o_rvalid && i_rready;

  // bank responses land in their tag's slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      fill[s] = 1'b0;
      fill_data[s] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_resp_valid[b] && i_resp[b].tag == TAG_W'(s)) begin
          fill[s] = 1'b1;
          fill_data[s] = fill_data[s] | i_resp[b].data;
        end
      end
    end
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_alloc_valid) tail_r <= tail_r + 1'b1;
      if (r_take) head_r <= head_r + 1'b1;
      if (i_alloc_valid && !r_take) count_r <= count_r + 1'b1;
      else if (r_take && !i_alloc_valid) count_r <= count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_alloc_valid && tail_r == TAG_W'(s)) done_r[s] <= i_alloc_done;
        else if (fill[s]) done_r[s] <= 1'b1;
        else if (r_take && head_r == TAG_W'(s)) done_r[s] <= 1'b0;
      end
    end
  end

  // beat payload
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (i_alloc_valid && tail_r == TAG_W'(s)) begin
        data_r[s] <= '0;
        resp_r[s] <= i_alloc_resp;
        last_r[s] <= i_alloc_last;
        id_r[s]   <= i_alloc_id;
      end else if (fill[s]) begin
        data_r[s] <= fill_data[s];
      end
    end
  end

  assign o_alloc_ready = count_r != (TAG_W + 1)'(SLOTS);
  assign o_alloc_tag   = tail_r;

  // response fields are forced while not valid, because the slots have no reset
  assign o_rvalid      = done_r[head_r];
  assign o_rid         = id_r[head_r];
  assign o_rdata       = data_r[head_r];
  assign o_rresp       = o_rvalid ? resp_r[head_r] : AXI_RESP_OKAY;
  assign o_rlast       = o_rvalid && last_r[head_r];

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

  // allocation and fill rules
  assert property (i_alloc_valid |-> o_alloc_ready);
  assert property (count_r <= (TAG_W + 1)'(SLOTS));
  assert property (count_r == '0 |-> done_r == '0);
  assert property (o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    // a response fills a slot that waits for it, and never the slot being allocated
    assert property (i_resp_valid[b] |-> !done_r[i_resp[b].tag]
                     && {1'b0, TAG_W'(i_resp[b].tag - head_r)} < count_r);
    for (genvar other = b + 1; other < NUM_BANKS; other++) begin : g_pair
      assert property (i_resp_valid[b] && i_resp_valid[other]
          |-> i_resp[b].tag != i_resp[other].tag);
    end
  end

`endif

endmodule
