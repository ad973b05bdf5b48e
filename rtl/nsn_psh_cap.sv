// ============================================================================
// nsn_psh_cap.sv : per-group toggle cap with rotating start
// ============================================================================

module nsn_psh_cap
  import nsn_pkg::*;
#(
    localparam int unsigned POS_W   = $clog2(GROUP_SIZE),
    localparam int unsigned COUNT_W = $clog2(GROUP_SIZE + 1)
) (
    input  logic [GROUP_SIZE-1:0] i_want,   // by channel within the group
    input  logic [     POS_W-1:0] i_start,  // channel at position 0
    input  logic [   COUNT_W-1:0] i_cap,
    output logic [GROUP_SIZE-1:0] o_keep    // by channel within the group
);

  localparam int unsigned LEVELS = $clog2(GROUP_SIZE);

  // ==========================================================================
  // Channel order to position order
  // ==========================================================================
  logic [LEVELS:0][GROUP_SIZE-1:0] want_rot;

  assign want_rot[0] = i_want;

  for (genvar l = 0; l < LEVELS; l++) begin : g_rot_in
    localparam int unsigned SH = 1 << l;
    assign want_rot[l+1] = i_start[l] ?
        {want_rot[l][SH-1:0], want_rot[l][GROUP_SIZE-1:SH]} : want_rot[l];
  end

  // ==========================================================================
  // Prefix count of wants
  // ==========================================================================
  // Kogge-Stone scan, four adder levels for 16 positions. COUNT_W holds the
  // full count of a group, so no partial sum needs to saturate.
  logic [LEVELS:0][GROUP_SIZE-1:0][COUNT_W-1:0] count;

  for (genvar m = 0; m < GROUP_SIZE; m++) begin : g_count_init
    assign count[0][m] = COUNT_W'(want_rot[LEVELS][m]);
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_scan
    localparam int unsigned SPAN = 1 << l;
    for (genvar m = 0; m < GROUP_SIZE; m++) begin : g_pos
      if (m >= SPAN) begin : g_add
        assign count[l+1][m] = count[l][m] + count[l][m-SPAN];
      end else begin : g_pass
        assign count[l+1][m] = count[l][m];
      end
    end
  end

  // ==========================================================================
  // Keep decision
  // ==========================================================================
  // Position m is kept when the wants at positions 0 to m - 1 are below the
  // cap, which is the same as the inclusive count being at most the cap.
  logic [GROUP_SIZE-1:0] keep_pos;

  assign keep_pos[0] = want_rot[LEVELS][0] && (i_cap != '0);

  for (genvar m = 1; m < GROUP_SIZE; m++) begin : g_keep
    assign keep_pos[m] = want_rot[LEVELS][m] && (count[LEVELS][m-1] < i_cap);
  end

  // ==========================================================================
  // Position order back to channel order
  // ==========================================================================
  logic [LEVELS:0][GROUP_SIZE-1:0] keep_rot;

  assign keep_rot[0] = keep_pos;

  for (genvar l = 0; l < LEVELS; l++) begin : g_rot_out
    localparam int unsigned SH = 1 << l;
    assign keep_rot[l+1] = i_start[l] ?
        {keep_rot[l][GROUP_SIZE-SH-1:0], keep_rot[l][GROUP_SIZE-1:GROUP_SIZE-SH]} : keep_rot[l];
  end

  assign o_keep = keep_rot[LEVELS];

endmodule
