// ============================================================================
// mcol_func_sva.sv : repaired functional port as concurrent assertions
// ============================================================================

module mcol_func_sva #(
    parameter  int unsigned DEPTH     = 8,
    parameter  int unsigned WIDTH     = 4,
    parameter  bit          DUAL_PORT = 1'b0,
    localparam int unsigned AW        = $clog2(DEPTH)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_test_mode,
    input logic             i_mb_en,
    input logic             i_mb_steer,
    input logic             i_rep_update,
    input logic             merge_r,
    input logic             steer_r,
    input logic             i_f_ce,
    input logic             i_f_we,
    input logic [   AW-1:0] i_f_waddr,
    input logic [   AW-1:0] i_f_raddr,
    input logic [WIDTH-1:0] i_f_wdata,
    input logic [WIDTH-1:0] o_f_rdata
);

  // ==========================================================================
  // Fault-free reference
  // ==========================================================================
  // A repair change or BIST steering leaves the memory content undefined
  // for the port, so every word is forgotten then. Test mode keeps the
  // memory disabled, so accesses in test mode change nothing.
  logic                    disturb;
  logic                    read_check;
  logic        [DEPTH-1:0] written_r;
  logic        [WIDTH-1:0] word_r     [DEPTH];
  logic        [WIDTH-1:0] ref_word;
  int unsigned             checks = 0;

  assign disturb = i_rep_update || merge_r || i_mb_en || i_mb_steer || steer_r;
  assign read_check = !disturb && !i_test_mode && i_f_ce && (DUAL_PORT || !i_f_we)
                      && written_r[i_f_raddr];
  assign ref_word = word_r[i_f_raddr];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || disturb) begin
      written_r <= '0;
    end else if (i_f_ce && i_f_we && !i_test_mode) begin
      written_r[i_f_waddr] <= 1'b1;
      word_r[i_f_waddr]    <= i_f_wdata;
    end
    if (i_rst_n && read_check) begin
      checks <= checks + 1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  a_read_data :
  assert property (disable iff (!i_rst_n) read_check |=> o_f_rdata == $past(ref_word));

endmodule

bind nsn_mcol mcol_func_sva #(
    .DEPTH    (DEPTH),
    .WIDTH    (WIDTH),
    .DUAL_PORT(DUAL_PORT)
) u_mcol_func_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_test_mode (i_test_mode),
    .i_mb_en     (i_mb_en),
    .i_mb_steer  (i_mb_steer),
    .i_rep_update(i_rep_update),
    .merge_r     (merge_r),
    .steer_r     (steer_r),
    .i_f_ce      (i_f_ce),
    .i_f_we      (i_f_we),
    .i_f_waddr   (i_f_waddr),
    .i_f_raddr   (i_f_raddr),
    .i_f_wdata   (i_f_wdata),
    .o_f_rdata   (o_f_rdata)
);
