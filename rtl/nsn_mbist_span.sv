// ============================================================================
// nsn_mbist_span.sv : group members, sizes and address ranges of a set
// ============================================================================

module nsn_mbist_span
  import nsn_pkg::*;
#(
    parameter int unsigned                         NUM_MEMS = 4,
    parameter logic        [MAX_MEMS*MEM_AW_W-1:0] MEM_AW   = '0
) (
    input  logic [ NUM_MEMS-1:0]                i_set,
    // Only the group fields of the used memories are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ MAX_MEMS-1:0][          1:0] i_group,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [MB_GROUPS-1:0][ NUM_MEMS-1:0] o_members,
    output logic [MB_GROUPS-1:0]                o_any,
    output logic [MB_GROUPS-1:0][MB_ADDR_W-1:0] o_last,
    output logic [MB_GROUPS-1:0][ MEM_AW_W-1:0] o_width,
    output logic [MB_GROUPS-1:0][  MEM_IDX_W:0] o_count
);

  // Address width of memory k, clipped to the bus
  function automatic int unsigned width_of(input int unsigned k);
    int unsigned w;
    w = int'(MEM_AW[k*MEM_AW_W+:MEM_AW_W]);
    return (w > MB_ADDR_W) ? MB_ADDR_W : w;
  endfunction

  // The widest member sets the range. Each threshold is an OR over the
  // members at least that wide, so the last address comes out as a
  // thermometer code without a compare chain.
  always_comb begin
    for (int g = 0; g < MB_GROUPS; g++) begin
      o_count[g] = '0;
      for (int k = 0; k < NUM_MEMS; k++) begin
        o_members[g][k] = i_set[k] && (i_group[k] == 2'(g));
        o_count[g]      = o_count[g] + (MEM_IDX_W + 1)'(o_members[g][k]);
      end
      o_any[g]   = |o_members[g];

      o_last[g]  = '0;
      o_width[g] = '0;
      for (int a = 1; a <= MB_ADDR_W; a++) begin
        for (int k = 0; k < NUM_MEMS; k++) begin
          if (o_members[g][k] && (width_of(k) >= a)) begin
            o_last[g][a-1] = 1'b1;
            o_width[g]     = MEM_AW_W'(a);
          end
        end
      end
    end
  end

endmodule
