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
  localparam int STORE_DEPTH = DEPTH - 1;
  localparam int POINTER_W = STORE_DEPTH > 1 ? $clog2(STORE_DEPTH) : 1;

  typedef struct packed {
    logic     mergeable;
    bank_op_t op;
  } entry_t;

  // Every pushed set counts one, so a merge increments the count from flops
  // and the late push compare only selects the result.
  function automatic entry_t merge_into(input entry_t entry, input logic [DATA_W-1:0] data,
                                        input logic from_reg);
    merge_into = entry;
    merge_into.op.data = entry.op.data | data;
    if (entry.op.sets != '1) merge_into.op.sets = entry.op.sets + 1'b1;
    merge_into.op.from_reg = entry.op.from_reg || from_reg;
  endfunction

  function automatic logic [POINTER_W-1:0] advance(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(STORE_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // head entry
  entry_t head_r;
  entry_t head_nxt;
  entry_t head_kept;
  logic head_valid_r;
  logic head_valid_nxt;

  // circular store behind the head
  entry_t store_r[STORE_DEPTH];
  entry_t store_nxt[STORE_DEPTH];
  logic [STORE_DEPTH-1:0] store_valid_r;
  logic [STORE_DEPTH-1:0] store_valid_nxt;
  logic [POINTER_W-1:0] read_pointer_r;
  logic [POINTER_W-1:0] read_pointer_nxt;
  logic [POINTER_W-1:0] write_pointer_r;
  logic [POINTER_W-1:0] write_pointer_nxt;
  entry_t next_entry;
  entry_t next_moved;
  logic next_valid;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;
  logic almost_full;
  logic full_r;
  logic full_nxt;

  logic push;
  logic pop;
  logic push_is_set;
  entry_t push_entry;
  logic head_same_file;
  logic head_hit;
  logic next_same_file;
  logic next_hit;
  logic [STORE_DEPTH-1:0] same_file;
  logic [STORE_DEPTH-1:0] merge_hit;
  logic merge;
  logic append;
  logic head_takes_push;
  logic store_append;

  assign push = i_push_valid && !full_r;
  assign pop = i_head_pop && head_valid_r;
  assign push_is_set = i_push_op.kind == OP_SET;
  assign push_entry = '{mergeable: push_is_set, op: i_push_op};

  // row and file match against every entry
  assign head_same_file = head_valid_r && head_r.op.local_file == i_push_op.local_file;
  assign head_hit = head_same_file && head_r.mergeable && head_r.op.word == i_push_op.word;

  always_comb begin
    for (int i = 0; i < STORE_DEPTH; i++) begin
      same_file[i] = store_valid_r[i] && store_r[i].op.local_file == i_push_op.local_file;
      merge_hit[i] = same_file[i] && store_r[i].mergeable && store_r[i].op.word == i_push_op.word;
    end
  end

  // The oldest store entry is matched again on its own, so the copy that moves
  // into the head on a pop is not selected out of the merged store.
  always_comb begin
    next_entry = '0;
    next_valid = 1'b0;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      if (read_pointer_r == POINTER_W'(i)) begin
        next_entry = next_entry | store_r[i];
        next_valid = next_valid | store_valid_r[i];
      end
    end
  end

  assign next_same_file = next_valid && next_entry.op.local_file == i_push_op.local_file;
  assign next_hit = next_same_file && next_entry.mergeable && next_entry.op.word == i_push_op.word;

  // a set never joins the head while it leaves
  assign merge = push && push_is_set && ((head_hit && !pop) || |merge_hit);
  assign append = push && !merge;
  assign head_takes_push = !head_valid_r || (pop && !next_valid);
  assign store_append = append && !head_takes_push;

  // merge and fence
  always_comb begin
    head_kept  = head_r;
    next_moved = next_entry;
    if (push && push_is_set && head_hit)
      head_kept = merge_into(head_r, i_push_op.data, i_push_op.from_reg);
    if (push && !push_is_set && head_same_file) head_kept.mergeable = 1'b0;
    if (push && push_is_set && next_hit)
      next_moved = merge_into(next_entry, i_push_op.data, i_push_op.from_reg);
    if (push && !push_is_set && next_same_file) next_moved.mergeable = 1'b0;
  end

  // The pop is late in the cycle, so it only picks the next head among ready
  // copies and moves the read pointer.
  always_comb begin
    if (pop) begin
      head_nxt = next_valid ? next_moved : push_entry;
      head_valid_nxt = next_valid || push;
    end else if (head_valid_r) begin
      head_nxt = head_kept;
      head_valid_nxt = 1'b1;
    end else begin
      head_nxt = push_entry;
      head_valid_nxt = push;
    end
  end

  // The free slot at the write pointer takes every push. Only its valid bit
  // waits for the merge and pop decisions.
  always_comb begin
    store_nxt = store_r;
    store_valid_nxt = store_valid_r;

    for (int i = 0; i < STORE_DEPTH; i++) begin
      if (push && push_is_set && merge_hit[i])
        store_nxt[i] = merge_into(store_r[i], i_push_op.data, i_push_op.from_reg);
      if (push && !push_is_set && same_file[i]) store_nxt[i].mergeable = 1'b0;
      if (push && write_pointer_r == POINTER_W'(i)) store_nxt[i] = push_entry;
      if (pop && next_valid && read_pointer_r == POINTER_W'(i)) store_valid_nxt[i] = 1'b0;
      if (store_append && write_pointer_r == POINTER_W'(i)) store_valid_nxt[i] = 1'b1;
    end
  end

  assign read_pointer_nxt = pop && next_valid ? advance(read_pointer_r) : read_pointer_r;
  assign write_pointer_nxt = store_append ? advance(write_pointer_r) : write_pointer_r;

  // The merge decision arrives late from the push compare, so both counts and
  // the full flag are prepared from flops and append and pop only select.
  assign count_up = count_r + 1'b1;
  assign count_down = count_r - 1'b1;
  assign almost_full = count_r == COUNT_W'(DEPTH - 1);

  always_comb begin
    count_nxt = count_r;
    if (append && !pop) count_nxt = count_up;
    else if (!append && pop) count_nxt = count_down;
  end

  assign full_nxt = !pop && (append ? almost_full : full_r);

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    store_r <= store_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r    <= 1'b0;
      store_valid_r   <= '0;
      read_pointer_r  <= '0;
      write_pointer_r <= '0;
      count_r         <= '0;
      full_r          <= 1'b0;
    end else begin
      head_valid_r    <= head_valid_nxt;
      store_valid_r   <= store_valid_nxt;
      read_pointer_r  <= read_pointer_nxt;
      write_pointer_r <= write_pointer_nxt;
      count_r         <= count_nxt;
      full_r          <= full_nxt;
    end
  end

  assign o_push_ready = !full_r;
  assign o_head_valid = head_valid_r;
  assign o_head_op = head_r.op;
  assign o_empty = !head_valid_r;

  always_comb begin
    o_reg_pending = head_valid_r && head_r.op.from_reg;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      o_reg_pending |= store_valid_r[i] && store_r[i].op.from_reg;
    end
  end

  if (DEPTH < 2) begin : g_depth_check
    $error("coalescer needs a depth of at least 2");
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

  logic [COUNT_W-1:0] store_count;
  logic [STORE_DEPTH-1:0] store_thermometer;
  logic [POINTER_W-1:0] store_end;

  assign store_count = count_r - COUNT_W'(head_valid_r);

  // valid slots run from the read pointer, in queue order
  always_comb begin
    for (int k = 0; k < STORE_DEPTH; k++) begin
      store_thermometer[(int'(read_pointer_r)+k)%STORE_DEPTH] = k < int'(store_count);
    end
  end

  assign store_end = POINTER_W'((int'(read_pointer_r) + int'(store_count)) % STORE_DEPTH);

  assert property (head_valid_r == (count_r != '0))
  else $error("coalescer head valid does not match the count");

  assert property (int'(read_pointer_r) < STORE_DEPTH && int'(write_pointer_r) < STORE_DEPTH)
  else $error("coalescer pointer outside the store");

  assert property (store_valid_r == store_thermometer)
  else $error("coalescer store valid bits do not match the count");

  assert property (write_pointer_r == store_end)
  else $error("coalescer write pointer does not follow the read pointer and count");

  assert property (push |-> !store_valid_r[write_pointer_r])
  else $error("push over a valid store entry");

  assert property (push && push_is_set |-> i_push_op.sets == SET_COUNT_W'(1))
  else $error("pushed set does not count one");

  assert property (count_r <= COUNT_W'(DEPTH))
  else $error("coalescer count above depth");

  assert property ($onehot0({head_hit, merge_hit}))
  else $error("set matches two mergeable entries");

  assert property (i_head_pop |-> o_head_valid)
  else $error("pop of an empty coalescer");

  assert property (full_r == (count_r == COUNT_W'(DEPTH)))
  else $error("coalescer full flag does not follow the count");

  assert property (o_push_ready == (count_r != COUNT_W'(DEPTH)))
  else $error("push ready does not follow the count");

  assert property (o_head_valid && !i_head_pop |=> o_head_valid)
  else $error("head lost without a pop");
`endif

endmodule
