// ============================================================================
// tb_rst_edge.sv : fence and repair reset copies change at clock edges
// ============================================================================

`timescale 1ps / 1ps

package tb_rst_edge_pkg;

  localparam int unsigned RST_EDGE_AXI = 0;
  localparam int unsigned RST_EDGE_REP = 1;

  // Checked inputs, falls and changes away from an edge, by reset
  int unsigned rst_edge_inputs[2] = '{0, 0};
  int unsigned rst_edge_falls [2] = '{0, 0};
  int unsigned rst_edge_late  [2] = '{0, 0};

endpackage

module tb_rst_edge #(
    parameter int unsigned KIND = 0
) (
    input logic i_clk,
    input logic i_rst_n
);
  import tb_pkg::*;
  import tb_rst_edge_pkg::*;

  localparam int unsigned PRINTS = 4;

  string       path;
  int unsigned late = 0;
  time         rise_last = 0;
  time   rise_prev = 0;
  time   changes[$];
  logic  level_q = 1'bx;

  initial begin
    path = $sformatf("%m");
    rst_edge_inputs[KIND]++;
  end

  always @(posedge i_clk) begin
    rise_prev = rise_last;
    rise_last = $time;
  end

  // Time zero holds the initial values only
  always @(i_rst_n) begin
    if ($time != 0) changes.push_back($time);
    if (level_q === 1'b1 && i_rst_n === 1'b0) rst_edge_falls[KIND]++;
    level_q = i_rst_n;
  end

  // Checked half a period later, so that a change at an edge is never
  // compared before this module has stamped the edge itself. The only
  // rising edge since the last falling one is rise_last.
  function automatic void check_changes();
    foreach (changes[n]) begin
      if (changes[n] != rise_last) begin
        rst_edge_late[KIND]++;
        late++;
        if (late <= PRINTS) begin
          tb_error($sformatf("%s changed to %b at %0t ps, between rising edges of i_clk at %0t and %0t ps",
                             path, i_rst_n, changes[n],
                             changes[n] > rise_last ? rise_last : rise_prev,
                             changes[n] > rise_last ? rise_last + CLK_PERIOD_PS : rise_last));
        end else begin
          tb_errors++;
        end
      end
    end
    changes.delete();
  endfunction

  always @(negedge i_clk) check_changes();

  final check_changes();

endmodule

// ============================================================================
// Inputs checked
// ============================================================================
// Every reset input that the key-on manager and its slice manager decide
// on. The netlist has no such modules.
`ifndef NSN_NETLIST
bind nsn_kon tb_rst_edge #(
    .KIND(tb_rst_edge_pkg::RST_EDGE_AXI)
) u_rst_edge_axi (
    .i_clk  (i_clk),
    .i_rst_n(i_axi_rst_copy_n)
);

bind nsn_kon tb_rst_edge #(
    .KIND(tb_rst_edge_pkg::RST_EDGE_REP)
) u_rst_edge_rep (
    .i_clk  (i_clk),
    .i_rst_n(i_rep_rst_copy_n)
);

bind nsn_kon_slice tb_rst_edge #(
    .KIND(tb_rst_edge_pkg::RST_EDGE_AXI)
) u_rst_edge_axi (
    .i_clk  (i_clk),
    .i_rst_n(i_axi_rst_copy_n)
);

bind nsn_kon_slice tb_rst_edge #(
    .KIND(tb_rst_edge_pkg::RST_EDGE_REP)
) u_rst_edge_rep (
    .i_clk  (i_clk),
    .i_rst_n(i_rep_rst_copy_n)
);

bind nsn_kon_rep tb_rst_edge #(
    .KIND(tb_rst_edge_pkg::RST_EDGE_REP)
) u_rst_edge_rep (
    .i_clk  (i_clk),
    .i_rst_n(i_rep_rst_copy_n)
);
`endif
