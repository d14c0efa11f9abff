module bc_coalescer
  import bc_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_push_valid,
    input  bank_op_t i_push_op,
    output logic     o_push_ready,
    output logic     o_head_valid,
    output bank_op_t o_head_op,
    input  logic     i_head_pop,
    output logic     o_empty,
    output logic     o_reg_pending
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic     mergeable;
    bank_op_t op;
  } entry_t;

  entry_t entry_r[DEPTH];
  entry_t entry_nxt[DEPTH];
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] valid_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic full_r;

  logic push;
  logic pop;
  logic push_is_set;
  logic [DEPTH-1:0] same_file;
  logic [DEPTH-1:0] merge_hit;
  logic merge;
  logic append;
  logic [SET_COUNT_W:0] sets_sum[DEPTH];

  assign push = i_push_valid && !full_r;
  assign pop = i_head_pop && valid_r[0];
  assign push_is_set = i_push_op.kind == OP_SET;

  // row and file match against every entry
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      same_file[i] = valid_r[i] && entry_r[i].op.local_file == i_push_op.local_file;
      merge_hit[i] = same_file[i] && entry_r[i].mergeable && entry_r[i].op.word == i_push_op.word
          && !(i == 0 && pop);
    end
  end

  assign merge  = push && push_is_set && |merge_hit;
  assign append = push && !merge;

  // merge, append, then shift on pop
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      sets_sum[i] = {1'b0, entry_r[i].op.sets} + {1'b0, i_push_op.sets};
    end
  end

  always_comb begin
    entry_nxt = entry_r;
    valid_nxt = valid_r;

    for (int i = 0; i < DEPTH; i++) begin
      if (merge && merge_hit[i]) begin
        entry_nxt[i].op.data = entry_r[i].op.data | i_push_op.data;
        entry_nxt[i].op.sets = sets_sum[i][SET_COUNT_W] ? '1 : sets_sum[i][SET_COUNT_W-1:0];
        entry_nxt[i].op.from_reg = entry_r[i].op.from_reg || i_push_op.from_reg;
      end
      if (push && !push_is_set && same_file[i]) entry_nxt[i].mergeable = 1'b0;
      if (append && i == int'(count_r)) begin
        entry_nxt[i].op = i_push_op;
        entry_nxt[i].mergeable = push_is_set;
        valid_nxt[i] = 1'b1;
      end
    end

    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        entry_nxt[i] = entry_nxt[i+1];
        valid_nxt[i] = valid_nxt[i+1];
      end
      valid_nxt[DEPTH-1] = 1'b0;
    end
  end

  assign count_nxt = count_r + COUNT_W'(append) - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
      full_r  <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      count_r <= count_nxt;
      full_r  <= count_nxt == COUNT_W'(DEPTH);
    end
  end

  assign o_push_ready = !full_r;
  assign o_head_valid = valid_r[0];
  assign o_head_op = entry_r[0].op;
  assign o_empty = !valid_r[0];

  always_comb begin
    o_reg_pending = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      o_reg_pending |= valid_r[i] && entry_r[i].op.from_reg;
    end
  end

`ifndef SYNTHESIS
  logic [DEPTH-1:0] valid_thermometer;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) valid_thermometer[i] = i < int'(count_r);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == valid_thermometer)
  else $error("coalescer valid bits do not match the count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("coalescer count above depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(merge_hit))
  else $error("set matches two mergeable entries");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("pop of an empty coalescer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_ready == (count_r != COUNT_W'(DEPTH)))
  else $error("push ready does not follow the count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_head_valid && !i_head_pop |=> o_head_valid)
  else $error("head lost without a pop");
`endif

endmodule
