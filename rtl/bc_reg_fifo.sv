module bc_reg_fifo #(
    parameter  int DEPTH   = 2,
    parameter  int WIDTH   = 8,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_full,

    input  logic             i_pop,
    output logic [WIDTH-1:0] o_pop_data,
    output logic             o_empty
);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] head_nxt;
  logic head_from_push;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign read_ptr_nxt = next_ptr(read_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      if (i_push) write_ptr_r <= next_ptr(write_ptr_r);
      if (i_pop) read_ptr_r <= read_ptr_nxt;
      if (i_push && !i_pop) count_r <= count_r + 1'b1;
      else if (i_pop && !i_push) count_r <= count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) entry_r[write_ptr_r] <= i_push_data;
  end

  // head copy
  // The entry at the read pointer is kept again in its own register, so the
  // consumer sees a flop output instead of a mux on the read pointer. Both
  // candidates are ready from flops, and the pop only selects between them.
  assign head_from_push = count_r == '0 || (i_pop && count_r == COUNT_W'(1));

  always_comb begin
    head_nxt = head_r;
    if (i_push && head_from_push) head_nxt = i_push_data;
    else if (i_pop) head_nxt = entry_r[read_ptr_nxt];
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_full     = count_r == COUNT_W'(DEPTH);
  assign o_empty    = count_r == '0;
  assign o_pop_data = head_r;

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

  assert property (i_push |-> !o_full);
  assert property (i_pop |-> !o_empty);
  assert property (count_r <= COUNT_W'(DEPTH));
  assert property (!o_empty |-> head_r == entry_r[read_ptr_r]);
`endif

endmodule
