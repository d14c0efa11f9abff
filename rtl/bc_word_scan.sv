module bc_word_scan
  import bc_pkg::*;
(
    input  logic [DATA_W-1:0] i_bits,
    output logic              o_nonzero,
    output logic              o_multi,
    output logic [ BIT_W-1:0] o_index
);

  localparam int GROUP_BITS = 8;
  localparam int GROUPS = DATA_W / GROUP_BITS;
  localparam int GROUP_SEL_W = $clog2(GROUP_BITS);
  localparam int GROUP_W = $clog2(GROUPS);

  logic [ GROUPS-1:0]                  group_any;
  logic [ GROUPS-1:0]                  group_multi;
  logic [ GROUPS-1:0][GROUP_SEL_W-1:0] group_index;
  logic [GROUP_W-1:0]                  first_group;
  logic                                groups_multi;

  // lowest bit within each group of eight
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_BITS-1:0] slice;
      logic seen;
      slice = i_bits[g*GROUP_BITS+:GROUP_BITS];
      group_any[g] = |slice;
      group_index[g] = '0;
      group_multi[g] = 1'b0;
      seen = 1'b0;
      for (int b = 0; b < GROUP_BITS; b++) begin
        if (slice[b]) begin
          if (seen) group_multi[g] = 1'b1;
          else group_index[g] = GROUP_SEL_W'(b);
          seen = 1'b1;
        end
      end
    end
  end

  // lowest group
  always_comb begin
    logic seen;
    first_group  = '0;
    groups_multi = 1'b0;
    seen         = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any[g]) begin
        if (seen) groups_multi = 1'b1;
        else first_group = GROUP_W'(g);
        seen = 1'b1;
      end
    end
  end

  assign o_nonzero = |group_any;
  assign o_multi   = groups_multi || |group_multi;
  assign o_index   = {first_group, group_index[first_group]};

endmodule
