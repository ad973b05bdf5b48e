// ============================================================================
// tb_nsn_tap.sv : unit testbench of the TAP, crossing and arbiter
// ============================================================================

// The instruction codes and register layouts below are written from the TAP
// section of the specification, not taken from the RTL package.
module tb_nsn_tap;
  import nsn_pkg::*;

  `include "nsn_regs.svh"

  localparam logic [31:0] IDCODE = 32'h1A5B_1001;
  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned MAX_WAIT = 8;
  localparam int unsigned RUN_CYCLES = 8000;
  localparam int unsigned NUM_MEMS = 12;

  // ==========================================================================
  // TAP register layouts
  // ==========================================================================
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam logic [3:0] IR_REG_ACCESS = 4'h8;
  localparam logic [3:0] IR_ATE_CTRL = 4'h9;
  localparam logic [3:0] IR_MISR_READ = 4'hA;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;

  localparam int unsigned REG_LEN = 43;
  localparam int unsigned ATE_LEN = 8;
  localparam int unsigned MISR_LEN = 65;

  localparam logic [7:0] ATE_NONE = 8'h00;
  localparam logic [7:0] ATE_START = 8'h01;
  localparam logic [7:0] ATE_ABORT = 8'h02;
  localparam logic [7:0] ATE_ENTER = 8'h04;
  localparam logic [7:0] ATE_EXIT = 8'h08;
  localparam logic [7:0] ATE_CFG_SRC = 8'h10;

  // Captured ATE_CTRL status
  localparam int unsigned ATE_DONE = 0;
  localparam int unsigned ATE_ERROR = 1;
  localparam int unsigned ATE_LOCKOUT = 2;
  localparam int unsigned ATE_BUSY = 3;
  localparam int unsigned ATE_RUN_DONE = 4;
  localparam int unsigned ATE_PASS = 5;
  localparam int unsigned ATE_SESSION = 6;
  localparam int unsigned ATE_TAP_RUN = 7;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic       [APB_ADDR_W-1:0] paddr;
  logic       [APB_DATA_W-1:0] pwdata;
  logic       [           3:0] pstrb;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        tck;
  logic                        trst_n;
  logic                        tms;
  logic                        tdi;
  logic                        tdo;
  logic                        tdo_en;
  cfg_t                        cfg;
  logic       [    WDOG_W-1:0] start_wdog;
  logic       [    WDOG_W-1:0] run_wdog;
  logic       [    RING_W-1:0] reg_seed;
  logic       [    MISR_W-1:0] reg_golden;
  logic                        reg_golden_en;
  logic                        reg_start;
  logic                        reg_cfg_src;
  logic                        reg_abort;
  logic                        tap_start;
  logic                        tap_cfg_src;
  logic                        tap_abort;
  logic                        irq;
  logic                        busy;
  logic                        done;
  logic                        pass;
  start_src_e                  source;
  logic                        in_system;
  logic                        if_active;
  logic       [    MISR_W-1:0] sig;
  logic       [CKPT_IDX_W-1:0] buf_raddr;
  logic       [    MISR_W-1:0] buf_rdata;
  logic                        rep_load_cmd;
  logic                        rep_read_cmd;
  logic                        win_we;
  logic       [   MEM_IDX_W:0] win_word;
  logic       [APB_DATA_W-1:0] win_wdata;
  rep_rec_t   [  MAX_MEMS-1:0] win;
  logic                        chain_busy;
  logic                        chain_hold;  // readout or load outside a run
  logic                        tap_kept;
  logic                        load_run;  // load outside a run, fallen due

  nsn_acc #(
      .IDCODE  (IDCODE),
      .NUM_MEMS(NUM_MEMS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'd0),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .i_tck           (tck),
      .i_trst_n        (trst_n),
      .i_tms           (tms),
      .i_tdi           (tdi),
      .o_tdo           (tdo),
      .o_tdo_en        (tdo_en),
      .o_cfg           (cfg),
      .i_desc_we       (1'b0),
      .i_desc_cfg      ('0),
      .o_start_wdog    (start_wdog),
      .o_run_wdog      (run_wdog),
      .o_reg_seed      (reg_seed),
      .o_reg_golden    (reg_golden),
      .o_reg_golden_en (reg_golden_en),
      .o_reg_start     (reg_start),
      .o_reg_cfg_src   (reg_cfg_src),
      .o_reg_abort     (reg_abort),
      .o_tap_start     (tap_start),
      .o_tap_cfg_src   (tap_cfg_src),
      .o_tap_abort     (tap_abort),
      .o_irq           (irq),
      .i_busy          (busy || chain_hold || load_run),
      .i_run_busy      (busy),
      .i_tap_kept      (tap_kept),
      .i_done          (done),
      .i_pass          (pass),
      .i_reason        (RSN_NONE),
      .i_state         (4'd0),
      .i_source        (source),
      .i_in_system     (in_system),
      .i_run_start     (1'b0),
      .i_pat_done      ('0),
      .i_sig           (sig),
      .i_first_fail_vld(1'b0),
      .i_first_fail_idx('0),
      .i_ckpt_count    ('0),
      .o_buf_raddr     (buf_raddr),
      .i_buf_rdata     (buf_rdata),
      .i_sec_count     ('0),
      .i_sec_addr_vld  (1'b0),
      .i_sec_addr      ('0),
      .i_ded_addr_vld  (1'b0),
      .i_ded_addr      ('0),
      .i_sec_event     (1'b0),
      .i_ded_event     (1'b0),
      .o_if_cfg        (),
      .o_if_clear      (),
      .i_if_status     ('0),
      .i_if_disable    (1'b0),
      .i_if_active     (if_active),
      .i_mb_desc_we    (1'b0),
      .i_mb_desc_cfg   ('0),
      .o_mb_cfg        (),
      .o_rep_load_cmd  (rep_load_cmd),
      .o_rep_load_tap  (),
      .o_rep_read_cmd  (rep_read_cmd),
      .o_win_we        (win_we),
      .o_win_word      (win_word),
      .o_win_wdata     (win_wdata),
      .i_win           (win),
      .o_status_w1c    (),
      .i_st_loaded     (1'b0),
      .i_st_rep_ded    (1'b0),
      .i_st_rep_timeout(1'b0),
      .i_st_soft_seen  (1'b0),
      .i_st_collar_fail(1'b0),
      .i_st_collar_idx ('0),
      .i_st_too_long   (1'b0),
      .i_st_read_done  (1'b0),
      .i_chain_busy    (chain_busy),
      .i_cmd_dropped   (1'b0),
      .i_mem_status    ('0),
      .i_first         ('0),
      .i_run_len       ('0),
      .i_cycles        ('0)
  );

  // ==========================================================================
  // Clock, watchdog and buffer model
  // ==========================================================================
  // 384 MHz, period 2,604 ps
  initial clk = 1'b0;
  always #1302ps clk = ~clk;

  int unsigned cycles;
  int unsigned errors;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_tap: watchdog expired after %0d cycles", cycles);
    end
  end

  logic [MISR_W-1:0] buf_mem[CKPT_ENTRIES];

  always @(posedge clk) begin
    buf_rdata <= buf_mem[buf_raddr];
  end

  // ==========================================================================
  // Key-on manager stand-in
  // ==========================================================================
  // A run starts on a start pulse while idle, unless an abort comes with it
  // or an in-field session is active, and ends with pass after RUN_CYCLES or
  // with fail on an abort. With load_due set, a TAP start meets a repair
  // load falling due and is kept, and it runs once load_due is cleared. An
  // abort cancels a kept start.
  logic        sm_start;
  logic        load_due;
  int unsigned run_left;
  int unsigned tap_starts;
  int unsigned tap_aborts;
  int unsigned reg_starts;
  logic        tap_abort_d;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      in_system <= 1'b0;
      done      <= 1'b0;
      pass      <= 1'b0;
      source    <= SRC_PWR_GOOD;
      run_left  <= 0;
    end else if (!busy) begin
      if (tap_kept && !load_run && !chain_hold && !reg_abort && !tap_abort && !if_active) begin
        busy      <= 1'b1;
        in_system <= 1'b1;
        done      <= 1'b0;
        pass      <= 1'b0;
        source    <= SRC_TAP;
        run_left  <= RUN_CYCLES;
      end else if ((reg_start || sm_start || (tap_start && !load_due)) && !reg_abort && !tap_abort
                   && !if_active) begin
        busy      <= 1'b1;
        in_system <= 1'b1;
        done      <= 1'b0;
        pass      <= 1'b0;
        source    <= reg_start ? SRC_APB : (sm_start ? SRC_SM : SRC_TAP);
        run_left  <= RUN_CYCLES;
      end
    end else if (reg_abort || tap_abort || run_left == 0) begin
      busy      <= 1'b0;
      in_system <= 1'b0;
      done      <= 1'b1;
      pass      <= !(reg_abort || tap_abort);
    end else begin
      run_left <= run_left - 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_run <= 1'b0;
      tap_kept <= 1'b0;
    end else begin
      if (tap_start && load_due && !busy) begin
        load_run <= 1'b1;
      end else if (!load_due) begin
        load_run <= 1'b0;
      end
      if (reg_abort || tap_abort || if_active) begin
        tap_kept <= 1'b0;
      end else if (tap_start && load_due && !busy) begin
        tap_kept <= 1'b1;
      end else if (!busy && !load_run && !chain_hold) begin
        tap_kept <= 1'b0;
      end
    end
  end

  logic        start_cfg_src;
  int unsigned load_cmds;
  int unsigned win_writes;

  initial begin
    tap_starts    = 0;
    tap_aborts    = 0;
    reg_starts    = 0;
    tap_abort_d   = 1'b0;
    start_cfg_src = 1'b0;
    load_cmds     = 0;
    win_writes    = 0;
  end

  // Repair window of nsn_mbist
  always @(posedge clk) begin
    if (win_we) begin
      win[win_word[MEM_IDX_W:1]][32*win_word[0]+:32] <= win_wdata;
      win_writes <= win_writes + 1;
    end
    if (rep_load_cmd) begin
      load_cmds <= load_cmds + 1;
    end
  end

  always @(posedge clk) begin
    if (tap_start) begin
      tap_starts    <= tap_starts + 1;
      start_cfg_src <= tap_cfg_src;
    end
    if (tap_abort && !tap_abort_d) begin
      tap_aborts <= tap_aborts + 1;
    end
    tap_abort_d <= tap_abort;
    if (reg_start) begin
      reg_starts <= reg_starts + 1;
    end
  end

  // APB and TAP on the bank in one cycle
  int unsigned collisions;

  initial collisions = 0;

  always @(posedge clk) begin
    if (dut.op_vld && dut.apb_bank) begin
      collisions <= collisions + 1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_nsn_tap: %s", what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    if (got !== want) begin
      errors++;
      $error("tb_nsn_tap: %s: got %016h, want %016h", what, got, want);
    end
  endtask

  // ==========================================================================
  // APB BFM, driven and sampled at the falling edge
  // ==========================================================================
  task automatic apb_setup(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
  endtask

  task automatic apb_finish(output logic [31:0] data, output logic err);
    int unsigned waits;
    waits = 0;
    @(negedge clk);
    penable = 1'b1;
    #100ps;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) begin
        $fatal(1, "tb_nsn_tap: APB access to %03h never ready", paddr);
      end
      @(negedge clk);
      #100ps;
    end
    data = prdata;
    err  = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    apb_setup(1'b1, addr, data);
    apb_finish(unused, err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    apb_setup(1'b0, addr, '0);
    apb_finish(data, err);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    apb_write(addr, data, err);
    check(!err, $sformatf("APB write to %03h answered PSLVERR", addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    apb_write(addr, data, err);
    check(err, $sformatf("APB write to %03h did not answer PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    logic        err;
    apb_read(addr, data, err);
    check(!err, $sformatf("APB read of %03h answered PSLVERR", addr));
    check_eq(64'(data), 64'(want), what);
  endtask

  // Holds the setup phase until a TAP access is about to be pending, so that
  // the APB access phase meets it in the same cycle.
  task automatic apb_collide(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic err);
    int unsigned waits;
    apb_setup(write, addr, wdata);
    waits = 0;
    while (!dut.u_cdc.act) begin
      waits++;
      if (waits > 4000) begin
        $fatal(1, "tb_nsn_tap: no TAP access to meet");
      end
      @(negedge clk);
    end
    apb_finish(rdata, err);
  endtask

  // ==========================================================================
  // JTAG BFM
  // ==========================================================================
  // TCK is 50 MHz with a random start phase, and its low phase is stretched
  // by up to 3 ns now and then, so it drifts against i_clk.
  logic tdo_en_seen;

  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #10ns;
    if ($urandom_range(7) == 0) begin
      #($urandom_range(3000) * 1ps);
    end
    tdo_value   = tdo;
    tdo_en_seen = tdo_en;
    tck         = 1'b1;
    #10ns;
    tck = 1'b0;
  endtask

  task automatic tck_tms(input logic tms_value);
    logic unused;
    tck_cycle(tms_value, 1'b0, unused);
  endtask

  task automatic jtag_reset_trst();
    #7ns;
    trst_n = 1'b0;
    #25ns;
    trst_n = 1'b1;
    #3ns;
  endtask

  task automatic jtag_reset_tms();
    repeat (5) tck_tms(1'b1);
  endtask

  task automatic jtag_idle(input int unsigned count);
    repeat (count) tck_tms(1'b0);
  endtask

  // Starts in Run-Test/Idle, Update-DR or Update-IR and ends in Update-IR
  task automatic shift_ir(input logic [3:0] code, output logic [3:0] captured);
    logic bit_out;
    tck_tms(1'b1);
    tck_tms(1'b1);
    tck_tms(1'b0);
    tck_tms(1'b0);
    for (int i = 0; i < 4; i++) begin
      tck_cycle(i == 3, code[i], bit_out);
      check(tdo_en_seen, "TDO enable low in Shift-IR");
      captured[i] = bit_out;
    end
    tck_tms(1'b1);
  endtask

  task automatic set_ir(input logic [3:0] code);
    logic [3:0] captured;
    shift_ir(code, captured);
    check_eq(64'(captured), 64'(IR_CAPTURE), "IR capture value");
  endtask

  // Starts in Run-Test/Idle, Update-DR or Update-IR and ends in Update-DR
  task automatic shift_dr(input logic [127:0] data_in, input int unsigned len,
                          output logic [127:0] data_out);
    logic bit_out;
    data_out = '0;
    tck_tms(1'b1);
    tck_tms(1'b0);
    tck_tms(1'b0);
    for (int i = 0; i < len; i++) begin
      tck_cycle(i == len - 1, data_in[i], bit_out);
      check(tdo_en_seen, "TDO enable low in Shift-DR");
      data_out[i] = bit_out;
    end
    tck_tms(1'b1);
  endtask

  // Stops in Shift-DR after some bits, for a reset in mid-access
  task automatic shift_dr_cut(input logic [127:0] data_in, input int unsigned bits);
    logic bit_out;
    tck_tms(1'b1);
    tck_tms(1'b0);
    tck_tms(1'b0);
    for (int i = 0; i < bits; i++) begin
      tck_cycle(1'b0, data_in[i], bit_out);
    end
  endtask

  // REG_ACCESS: one scan returns the result of the previous access
  typedef struct {
    logic        done;
    logic        error;
    logic        lockout;
    logic [31:0] rdata;
  } reg_result_t;

  task automatic reg_scan(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          output reg_result_t result);
    logic [127:0] out;
    shift_dr(128'({write, addr[11:2], data}), REG_LEN, out);
    result.rdata   = out[31:0];
    result.done    = out[32];
    result.error   = out[33];
    result.lockout = out[34];
    check(out[REG_LEN-1:35] == '0, "REG_ACCESS capture pad bits");
  endtask

  task automatic tap_write(input logic [11:0] addr, input logic [31:0] data,
                           output reg_result_t result);
    reg_result_t unused;
    reg_scan(1'b1, addr, data, unused);
    jtag_idle(2);
    reg_scan(1'b0, addr, '0, result);
    jtag_idle(2);
  endtask

  task automatic tap_read(input logic [11:0] addr, output reg_result_t result);
    reg_result_t unused;
    reg_scan(1'b0, addr, '0, unused);
    jtag_idle(2);
    reg_scan(1'b0, addr, '0, result);
    jtag_idle(2);
  endtask

  task automatic tap_write_ok(input logic [11:0] addr, input logic [31:0] data);
    reg_result_t result;
    tap_write(addr, data, result);
    check(result.done && !result.error && !result.lockout, $sformatf(
          "TAP write to %03h: done %0b error %0b lockout %0b",
          addr,
          result.done,
          result.error,
          result.lockout
          ));
  endtask

  task automatic tap_read_expect(input logic [11:0] addr, input logic [31:0] want,
                                 input string what);
    reg_result_t result;
    tap_read(addr, result);
    check(result.done && !result.error && !result.lockout, $sformatf(
          "TAP read of %03h: done %0b error %0b lockout %0b",
          addr,
          result.done,
          result.error,
          result.lockout
          ));
    check_eq(64'(result.rdata), 64'(want), what);
  endtask

  // ATE_CTRL: one command, then a poll that returns its status
  task automatic ate_command(input logic [7:0] command, output logic [7:0] status);
    logic [127:0] out;
    shift_dr(128'(command), ATE_LEN, out);
    jtag_idle(2);
    shift_dr(128'(ATE_NONE), ATE_LEN, out);
    jtag_idle(2);
    status = out[7:0];
  endtask

  task automatic ate_poll(output logic [7:0] status);
    logic [127:0] out;
    shift_dr(128'(ATE_NONE), ATE_LEN, out);
    jtag_idle(2);
    shift_dr(128'(ATE_NONE), ATE_LEN, out);
    jtag_idle(2);
    status = out[7:0];
  endtask

  task automatic read_idcode(input string what);
    logic [127:0] out;
    shift_dr('0, 32, out);
    jtag_idle(1);
    check_eq(out[63:0], 64'(IDCODE), what);
  endtask

  task automatic read_misr(input logic [63:0] want, input string what);
    logic [  3:0] captured;
    logic [127:0] out;
    shift_ir(IR_MISR_READ, captured);
    jtag_idle(2);
    shift_dr('0, MISR_LEN, out);
    jtag_idle(1);
    check(out[64], {what, ": MISR_READ not done"});
    check_eq(out[63:0], want, what);
  endtask

  task automatic wait_clk(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // An ATE_CTRL start that the key-on manager keeps, because a repair load
  // falls due as the start arrives
  task automatic keep_tap_start();
    logic [7:0] status;
    wait_run_end();
    @(negedge clk);
    load_due = 1'b1;
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_START, status);
    check(status[ATE_DONE] && !status[ATE_ERROR], "ATE start to be kept refused");
    check(tap_kept && load_run && !busy, "ATE start not kept");
  endtask

  task automatic release_chain();
    @(negedge clk);
    load_due = 1'b0;
    wait_clk(4);
  endtask

  task automatic wait_run_end();
    int unsigned waits;
    waits = 0;
    while (busy) begin
      waits++;
      if (waits > 10 * RUN_CYCLES) begin
        $fatal(1, "tb_nsn_tap: run never ended");
      end
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  logic        [127:0] out;
  logic        [127:0] pattern;
  logic        [  7:0] status;
  logic        [ 31:0] value;
  logic        [ 31:0] rdata;
  logic                err;
  logic        [  3:0] captured;
  reg_result_t         result;
  int unsigned         count;
  int unsigned         mark;
  int unsigned         mark2;

  initial begin
    errors     = 0;
    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    tck        = 1'b0;
    trst_n     = 1'b1;
    tms        = 1'b1;
    tdi        = 1'b0;
    sm_start   = 1'b0;
    if_active  = 1'b0;
    chain_busy = 1'b0;
    chain_hold = 1'b0;
    load_due   = 1'b0;
    win        = '0;
    sig        = {$urandom, $urandom};
    // A real falling edge, so that a two-state start also sees TRST*
    #1ns;
    trst_n = 1'b0;
    for (int e = 0; e < CKPT_ENTRIES; e++) begin
      buf_mem[e] = {$urandom, $urandom};
    end
    #($urandom_range(20000) * 1ps);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #($urandom_range(20000) * 1ps);
    trst_n = 1'b1;
    repeat (4) @(negedge clk);

    // ------------------------------------------------------------------------
    // IDCODE by default, IR capture, BYPASS
    // ------------------------------------------------------------------------
    check(!tdo_en, "TDO enabled after TRST*");
    jtag_idle(1);
    read_idcode("IDCODE selected by TRST*");
    set_ir(IR_BYPASS);
    jtag_idle(1);
    pattern = {$urandom, $urandom, $urandom, $urandom};
    shift_dr(pattern, 40, out);
    check_eq(64'(out[39:0]), 64'({pattern[38:0], 1'b0}), "BYPASS delays TDI by one bit");
    set_ir(4'h3);
    jtag_idle(1);
    shift_dr(pattern, 20, out);
    check_eq(64'(out[19:0]), 64'({pattern[18:0], 1'b0}), "unknown code selects BYPASS");
    set_ir(IR_IDCODE);
    jtag_idle(1);
    read_idcode("IDCODE instruction");
    set_ir(IR_BYPASS);
    jtag_reset_tms();
    jtag_idle(1);
    read_idcode("IDCODE selected by Test-Logic-Reset");

    // ------------------------------------------------------------------------
    // REG_ACCESS write and read with two idle cycles
    // ------------------------------------------------------------------------
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    value = $urandom;
    tap_write_ok(NSN_SEED_LO_OFFSET, value);
    read_expect(NSN_SEED_LO_OFFSET, value, "APB reads the TAP write");
    check_eq(64'(reg_seed[31:0]), 64'(value), "seed output after the TAP write");
    value = $urandom;
    write_ok(NSN_GOLDEN_HI_OFFSET, value);
    tap_read_expect(NSN_GOLDEN_HI_OFFSET, value, "TAP reads the APB write");
    tap_read_expect(NSN_ID_OFFSET, IDCODE, "TAP reads ID");
    tap_read_expect(NSN_CKPT_BUF_OFFSET + 12'h0A4, buf_mem[20][63:32], "TAP reads CKPT_BUF");
    tap_read_expect(NSN_CKPT_BUF_OFFSET + 12'h028, buf_mem[5][31:0], "TAP reads CKPT_BUF low");

    // Errors: unmapped address, CTRL, configuration write during a run
    tap_write(12'h01C, $urandom, result);
    check(result.done && result.error && !result.lockout, "TAP write to unmapped address");
    tap_read(12'h21C, result);
    check(result.done && result.error, "TAP read of unmapped address");
    mark = reg_starts;
    tap_write(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK, result);
    check(result.done && result.error, "TAP write to CTRL refused");
    wait_clk(4);
    check(reg_starts == mark && !busy, "TAP write to CTRL started a run");

    // Too early a capture reports the access as not done
    value = $urandom;
    reg_scan(1'b1, NSN_SEED_HI_OFFSET, value, result);
    reg_scan(1'b0, NSN_SEED_HI_OFFSET, '0, result);
    check(!result.done, "capture without idle cycles reports done");
    jtag_idle(2);
    reg_scan(1'b0, NSN_SEED_HI_OFFSET, '0, result);
    jtag_idle(2);
    check(result.done && result.rdata == value, "read after an early capture");

    // ------------------------------------------------------------------------
    // MISR_READ
    // ------------------------------------------------------------------------
    read_misr(sig, "MISR_READ");
    sig = {$urandom, $urandom};
    read_misr(sig, "MISR_READ of a new signature");
    shift_dr('0, MISR_LEN, out);
    shift_dr('0, MISR_LEN, out);
    check(!out[64] && out[63:0] == '0, "MISR_READ without idle cycles reports done");
    jtag_idle(2);

    // ------------------------------------------------------------------------
    // ATE_CTRL start and abort
    // ------------------------------------------------------------------------
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    mark = tap_starts;
    ate_command(ATE_START, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && !status[ATE_LOCKOUT], "ATE start status");
    check(tap_starts == mark + 1, "ATE start pulse");
    check(busy && source == SRC_TAP, "TAP run started");
    check(!start_cfg_src, "ATE start without CFG_SRC is an OTP run");
    ate_poll(status);
    check(status[ATE_BUSY] && status[ATE_TAP_RUN], "ATE poll shows the TAP run");
    ate_command(ATE_START, status);
    check(status[ATE_DONE] && status[ATE_ERROR], "ATE start during a run refused");
    check(tap_starts == mark + 1, "second ATE start pulsed");
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
    mark = tap_aborts;
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR], "ATE abort status");
    check(tap_aborts == mark + 1 && !busy && done && !pass, "ATE abort ended the run");
    ate_poll(status);
    check(!status[ATE_BUSY] && status[ATE_RUN_DONE] && !status[ATE_PASS], "status after abort");
    mark = tap_starts;
    ate_command(ATE_START | ATE_CFG_SRC, status);
    check(status[ATE_DONE] && !status[ATE_ERROR], "ATE register-run start status");
    check(tap_starts == mark + 1 && start_cfg_src, "ATE start with CFG_SRC is a register run");
    wait_run_end();
    ate_poll(status);
    check(status[ATE_RUN_DONE] && status[ATE_PASS] && !status[ATE_BUSY], "TAP run passed");
    mark = tap_aborts;
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && tap_aborts == mark,
          "ATE abort with no run is ignored");

    // ------------------------------------------------------------------------
    // Compression session
    // ------------------------------------------------------------------------
    ate_command(ATE_ENTER, status);
    check(status[ATE_DONE] && !status[ATE_ERROR], "ATE session entry");
    check(cfg.comp_mode && cfg.budget == BUDGET_50, "TAP session forces compression");
    read_expect(NSN_STATUS_OFFSET,
                32'(SRC_TAP) << 16 | NSN_STATUS_COMP_ACTIVE_MASK |
                NSN_STATUS_DONE_MASK | NSN_STATUS_PASS_MASK,
                "STATUS.COMP_ACTIVE");
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_COMP_EXIT_MASK);
    wait_clk(4);
    check(!busy, "APB start taken during a TAP session");
    ate_command(ATE_EXIT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && !cfg.comp_mode, "ATE session exit");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_ENTER_MASK);
    check(cfg.comp_mode && cfg.budget == BUDGET_50, "APB session forces compression");
    ate_command(ATE_EXIT, status);
    check(status[ATE_ERROR] && cfg.comp_mode, "ATE exit of an APB session refused");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_EXIT_MASK);
    check(!cfg.comp_mode, "APB session exit");
    ate_command(ATE_ENTER, status);
    jtag_reset_tms();
    wait_clk(8);
    check(!cfg.comp_mode, "Test-Logic-Reset ends the TAP session");
    jtag_idle(1);

    // ------------------------------------------------------------------------
    // Lockout during an in-system run
    // ------------------------------------------------------------------------
    write_ok(NSN_IRQ_STATUS_OFFSET, 32'h7);
    write_ok(NSN_IRQ_ENABLE_OFFSET, 32'h4);
    @(negedge clk);
    sm_start = 1'b1;
    @(negedge clk);
    sm_start = 1'b0;
    @(negedge clk);
    check(busy && in_system && source == SRC_SM, "in-system run started");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    value = $urandom;
    tap_write(NSN_IRQ_ENABLE_OFFSET, 32'h0, result);
    check(result.done && result.error && result.lockout, "REG_ACCESS refused under lockout");
    read_expect(NSN_IRQ_ENABLE_OFFSET, 32'h4, "refused write changed IRQ_ENABLE");
    check(irq, "lockout interrupt");
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK, "IRQ_STATUS.LOCKOUT");
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    mark = tap_aborts;
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && status[ATE_ERROR] && status[ATE_LOCKOUT],
          "ATE refused under lockout");
    check(busy && tap_aborts == mark, "locked-out abort reached the run");
    set_ir(IR_IDCODE);
    jtag_idle(1);
    read_idcode("IDCODE under lockout");
    set_ir(IR_BYPASS);
    jtag_idle(1);
    shift_dr(pattern, 8, out);
    check_eq(64'(out[7:0]), 64'({pattern[6:0], 1'b0}), "BYPASS under lockout");
    read_misr(sig, "MISR_READ under lockout");
    wait_run_end();
    read_expect(
        NSN_STATUS_OFFSET,
        NSN_STATUS_LOCKOUT_MASK | NSN_STATUS_DONE_MASK | NSN_STATUS_PASS_MASK | 32'(SRC_SM) << 16,
        "STATUS.LOCKOUT sticky after the run");
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK);
    read_expect(NSN_STATUS_OFFSET, NSN_STATUS_DONE_MASK | NSN_STATUS_PASS_MASK | 32'(SRC_SM) << 16,
                "STATUS.LOCKOUT cleared by W1C");
    check(!irq, "lockout interrupt cleared");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    tap_write_ok(NSN_IRQ_ENABLE_OFFSET, 32'h0);

    // ------------------------------------------------------------------------
    // Lockout during an in-field session
    // ------------------------------------------------------------------------
    // if_active stands in for the session level of the key-on manager
    @(negedge clk);
    if_active = 1'b1;
    tap_write(NSN_IRQ_ENABLE_OFFSET, 32'h4, result);
    check(result.done && result.error && result.lockout, "REG_ACCESS refused in a session");
    read_expect(NSN_IRQ_ENABLE_OFFSET, 32'h0, "refused write changed IRQ_ENABLE in a session");
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    // The refused start still reaches the key-on manager as a start event
    mark = tap_starts;
    ate_command(ATE_START, status);
    check(status[ATE_DONE] && status[ATE_ERROR] && status[ATE_LOCKOUT],
          "ATE start refused in a session");
    wait_clk(4);
    check(tap_starts == mark + 1, "refused TAP start not passed on");
    mark  = tap_starts;
    count = tap_aborts;
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && status[ATE_ERROR] && status[ATE_LOCKOUT],
          "ATE abort refused in a session");
    wait_clk(4);
    check(tap_aborts == count && tap_starts == mark, "ATE abort in a session");
    @(negedge clk);
    if_active = 1'b0;
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK);
    ate_poll(status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && !status[ATE_LOCKOUT],
          "ATE_CTRL accepted after the session");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);

    // ------------------------------------------------------------------------
    // MBIST and repair registers through REG_ACCESS
    // ------------------------------------------------------------------------
    value = $urandom;
    tap_write_ok(NSN_MB_CFG1_OFFSET, value);
    read_expect(NSN_MB_CFG1_OFFSET, value, "APB reads the TAP write of MB_CFG1");
    tap_read_expect(NSN_MB_CFG0_OFFSET, NSN_MB_CFG0_RESET, "TAP reads MB_CFG0");
    value = $urandom;
    tap_write_ok(NSN_REP_WIN_OFFSET + 12'(NUM_MEMS - 1) * NSN_REP_WIN_STRIDE + NSN_REP_WIN_HI_DELTA,
                 value);
    check_eq(64'(win[NUM_MEMS-1][63:32]), 64'(value), "TAP write of the last window entry");
    tap_read_expect(
        NSN_REP_WIN_OFFSET + 12'(NUM_MEMS - 1) * NSN_REP_WIN_STRIDE + NSN_REP_WIN_HI_DELTA, value,
        "TAP reads the last window entry");
    tap_read(
        NSN_REP_WIN_OFFSET + 12'(NSN_REP_WIN_ENTRIES - 1) * NSN_REP_WIN_STRIDE
             + NSN_REP_WIN_HI_DELTA,
        result);
    check(result.done && result.error && !result.lockout && result.rdata == '0,
          "TAP read of a window entry above NUM_MEMS");
    mark = load_cmds;
    tap_write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    check(load_cmds == mark + 1, "REP_CTRL.LOAD from the TAP");

    // The TAP's own run refuses the write with ERROR, without LOCKOUT
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_START, status);
    check(busy && source == SRC_TAP, "TAP run for the window refusal");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    count = win_writes;
    tap_write(NSN_REP_WIN_OFFSET, $urandom, result);
    check(result.done && result.error && !result.lockout, "window write during the TAP's run");
    check(win_writes == count, "window written during the TAP's run");
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_ABORT, status);
    check(!busy, "TAP run aborted");

    // A chain operation refuses it with ERROR as well
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    @(negedge clk);
    chain_busy = 1'b1;
    tap_write(NSN_MB_CFG2_OFFSET, $urandom, result);
    check(result.done && result.error && !result.lockout, "MB_CFG2 write during a chain operation");
    @(negedge clk);
    chain_busy = 1'b0;

    // An in-system run locks a window write and a load command out
    write_ok(NSN_IRQ_STATUS_OFFSET, 32'h7);
    @(negedge clk);
    sm_start = 1'b1;
    @(negedge clk);
    sm_start = 1'b0;
    @(negedge clk);
    check(busy && in_system && source == SRC_SM, "in-system run for the window lockout");
    count = win_writes;
    mark  = load_cmds;
    value = 32'(win[0][31:0]);
    tap_write(NSN_REP_WIN_OFFSET, ~value, result);
    check(result.done && result.error && result.lockout, "window write refused under lockout");
    tap_write(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK, result);
    check(result.done && result.error && result.lockout, "load command refused under lockout");
    check(win_writes == count && win[0][31:0] == value, "locked-out window write took effect");
    check(load_cmds == mark, "locked-out load command passed on");
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK, "window write lockout flagged");
    wait_run_end();
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK);

    // ------------------------------------------------------------------------
    // APB and TAP in the same cycle
    // ------------------------------------------------------------------------
    count = collisions;
    value = $urandom;
    fork
      begin
        reg_scan(1'b1, NSN_SEED_HI_OFFSET, value, result);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_SEED_HI_OFFSET, ~value, rdata, err);
    join
    check(collisions == count + 1, "write and write did not meet");
    read_expect(NSN_SEED_HI_OFFSET, value, "write and write: the TAP value remains");

    // A run limit above the reset value is stored as the reset value
    count = collisions;
    value = $urandom_range(NSN_RUN_WDOG_RESET);
    fork
      begin
        reg_scan(1'b0, NSN_RUN_WDOG_OFFSET, '0, result);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_RUN_WDOG_OFFSET, value, rdata, err);
    join
    reg_scan(1'b0, NSN_RUN_WDOG_OFFSET, '0, result);
    jtag_idle(2);
    check(collisions == count + 1, "APB write and TAP read did not meet");
    check(result.done && result.rdata == value, "APB write and TAP read: TAP reads the new value");

    count = collisions;
    mark  = 32'(start_wdog);
    value = $urandom;
    fork
      begin
        reg_scan(1'b1, NSN_START_WDOG_OFFSET, value, result);
        jtag_idle(2);
      end
      apb_collide(1'b0, NSN_START_WDOG_OFFSET, '0, rdata, err);
    join
    check(collisions == count + 1, "APB read and TAP write did not meet");
    check_eq(64'(rdata), 64'(mark), "APB read and TAP write: APB reads the old value");
    check_eq(64'(start_wdog), 64'(value), "APB read and TAP write: TAP value written");

    // One window word written by both: APB first, the TAP value remains
    count = collisions;
    value = $urandom;
    fork
      begin
        reg_scan(1'b1, NSN_REP_WIN_OFFSET + NSN_REP_WIN_STRIDE, value, result);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_REP_WIN_OFFSET + NSN_REP_WIN_STRIDE, ~value, rdata, err);
    join
    check(collisions == count + 1, "window write and write did not meet");
    check(!err, "APB window write refused");
    read_expect(NSN_REP_WIN_OFFSET + NSN_REP_WIN_STRIDE, value,
                "window write and write: the TAP value remains");

    // An APB load command holds the partition like an APB start
    count = collisions;
    mark  = load_cmds;
    mark2 = win_writes;
    fork
      begin
        reg_scan(1'b1, NSN_REP_WIN_OFFSET, $urandom, result);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK, rdata, err);
    join
    reg_scan(1'b0, NSN_REP_WIN_OFFSET, '0, result);
    jtag_idle(2);
    check(collisions == count + 1, "APB load and TAP window write did not meet");
    check(!err && load_cmds == mark + 1, "APB load and TAP window write: the load is taken");
    check(result.done && result.error && result.lockout && win_writes == mark2,
          "APB load and TAP window write: the write is refused as a lockout");
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK);

    // An APB readout command holds the chain before nsn_mbist reports it
    count = collisions;
    mark2 = win_writes;
    fork
      begin
        reg_scan(1'b1, NSN_REP_WIN_OFFSET, $urandom, result);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_READ_MASK, rdata, err);
    join
    reg_scan(1'b0, NSN_REP_WIN_OFFSET, '0, result);
    jtag_idle(2);
    check(collisions == count + 1, "APB readout and TAP window write did not meet");
    check(!err, "APB readout command refused");
    check(result.done && result.error && !result.lockout && win_writes == mark2,
          "APB readout and TAP window write: the write is refused with error");

    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    count = collisions;
    mark  = tap_starts;
    fork
      begin
        shift_dr(128'(ATE_START), ATE_LEN, out);
        jtag_idle(2);
      end
      apb_collide(1'b1, NSN_CTRL_OFFSET, NSN_CTRL_START_MASK, rdata, err);
    join
    shift_dr(128'(ATE_NONE), ATE_LEN, out);
    jtag_idle(2);
    status = out[7:0];
    check(collisions == count + 1, "APB start and ATE start did not meet");
    check(!err && source == SRC_APB, "APB start and ATE start: the APB run starts");
    check(status[ATE_ERROR] && status[ATE_LOCKOUT] && tap_starts == mark,
          "APB start and ATE start: the ATE start is refused");
    wait_run_end();
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_LOCKOUT_MASK);

    // ------------------------------------------------------------------------
    // Resets in mid-access, each followed at once by an access
    // ------------------------------------------------------------------------
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    write_ok(NSN_SEED_LO_OFFSET, 32'h1111_1111);

    // Block reset while the request is high: it is not performed
    value = $urandom | 32'h1;
    fork
      begin
        reg_scan(1'b1, NSN_SEED_LO_OFFSET, value, result);
        jtag_idle(2);
      end
      begin
        @(posedge dut.u_tap.req_r);
        #200ps;
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #200ps;
        rst_n = 1'b1;
      end
    join
    read_expect(NSN_SEED_LO_OFFSET, 32'h0, "request across a block reset was performed");
    reg_scan(1'b0, NSN_SEED_LO_OFFSET, '0, result);
    jtag_idle(2);
    check(!result.done, "access cut by a block reset reports done");
    tap_write_ok(NSN_SEED_LO_OFFSET, 32'h2222_2222);
    read_expect(NSN_SEED_LO_OFFSET, 32'h2222_2222, "TAP access after a block reset");

    // Block reset held over a whole access, APB and TAP at once after it
    @(negedge clk);
    rst_n = 1'b0;
    reg_scan(1'b1, NSN_SEED_LO_OFFSET, 32'h3333_3333, result);
    jtag_idle(2);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      write_ok(NSN_GOLDEN_LO_OFFSET, 32'h4444_4444);
      tap_write_ok(NSN_SEED_HI_OFFSET, 32'h5555_5555);
    join
    read_expect(NSN_SEED_LO_OFFSET, 32'h0, "write issued during a block reset was performed");
    read_expect(NSN_GOLDEN_LO_OFFSET, 32'h4444_4444, "APB access after a block reset");
    read_expect(NSN_SEED_HI_OFFSET, 32'h5555_5555, "TAP access after a held block reset");

    // TRST* in the shift: nothing is issued, IDCODE selected
    write_ok(NSN_SEED_LO_OFFSET, 32'h6666_6666);
    shift_dr_cut(128'({1'b1, NSN_SEED_LO_OFFSET[11:2], 32'h7777_7777}), 20);
    jtag_reset_trst();
    jtag_idle(1);
    read_idcode("IDCODE after TRST* in a shift");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    tap_read_expect(NSN_SEED_LO_OFFSET, 32'h6666_6666, "TRST* in the shift issued the write");

    // TRST* under a request: performed or not, never torn, then an access
    value = $urandom;
    fork
      begin
        reg_scan(1'b1, NSN_SEED_LO_OFFSET, value, result);
        jtag_idle(2);
      end
      begin
        @(posedge dut.u_tap.req_r);
        #500ps;
        trst_n = 1'b0;
        #25ns;
        trst_n = 1'b1;
      end
    join
    wait_clk(8);
    check(reg_seed[31:0] == 32'h6666_6666 || reg_seed[31:0] == value,
          "TRST* under a request tore the write");
    jtag_idle(1);
    read_idcode("IDCODE after TRST* under a request");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    tap_write_ok(NSN_SEED_LO_OFFSET, 32'h8888_8888);
    read_expect(NSN_SEED_LO_OFFSET, 32'h8888_8888, "TAP access after TRST*");

    // Test-Logic-Reset in the shift: nothing is issued
    shift_dr_cut(128'({1'b1, NSN_SEED_LO_OFFSET[11:2], 32'h9999_9999}), 42);
    jtag_reset_tms();
    jtag_idle(1);
    read_idcode("IDCODE after Test-Logic-Reset in a shift");
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    tap_read_expect(NSN_SEED_LO_OFFSET, 32'h8888_8888, "Test-Logic-Reset in the shift wrote");

    // ------------------------------------------------------------------------
    // TAP resets abort a TAP run, even with TCK stopped
    // ------------------------------------------------------------------------
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_START, status);
    check(busy && source == SRC_TAP, "TAP run for the TRST* abort");
    mark = tap_aborts;
    #40ns;
    trst_n = 1'b0;
    wait_clk(10);
    check(!busy && tap_aborts == mark + 1, "TRST* with TCK stopped did not abort the TAP run");
    trst_n = 1'b1;
    wait_clk(10);
    check(!tap_abort, "TAP abort held after TRST*");
    jtag_idle(1);

    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_START, status);
    check(busy && source == SRC_TAP, "TAP run for the Test-Logic-Reset abort");
    mark = tap_aborts;
    jtag_reset_tms();
    wait_clk(10);
    check(!busy && tap_aborts == mark + 1, "Test-Logic-Reset did not abort the TAP run");
    jtag_idle(1);

    // An in-system run goes on through TRST*
    @(negedge clk);
    sm_start = 1'b1;
    @(negedge clk);
    sm_start = 1'b0;
    mark = tap_aborts;
    trst_n = 1'b0;
    wait_clk(20);
    trst_n = 1'b1;
    check(busy && tap_aborts == mark, "TRST* aborted an in-system run");
    wait_run_end();
    jtag_idle(1);

    // ------------------------------------------------------------------------
    // A readout after a TAP run is not a run of the TAP
    // ------------------------------------------------------------------------
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_START, status);
    check(busy && source == SRC_TAP, "TAP run before the readout");
    wait_run_end();
    @(negedge clk);
    chain_hold = 1'b1;
    ate_poll(status);
    check(status[ATE_BUSY] && !status[ATE_TAP_RUN], "TAP_RUN set during a readout after a TAP run");
    mark = tap_aborts;
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR], "ATE abort during a readout");
    check(tap_aborts == mark, "ATE abort acted on a readout after a TAP run");
    #40ns;
    trst_n = 1'b0;
    wait_clk(20);
    trst_n = 1'b1;
    wait_clk(10);
    check(tap_aborts == mark, "TRST* acted on a readout after a TAP run");
    jtag_idle(1);
    set_ir(IR_BYPASS);
    jtag_reset_tms();
    wait_clk(20);
    check(tap_aborts == mark, "Test-Logic-Reset acted on a readout after a TAP run");
    jtag_idle(1);
    @(negedge clk);
    chain_hold = 1'b0;

    // ------------------------------------------------------------------------
    // A TAP start kept by the key-on manager is the TAP's own
    // ------------------------------------------------------------------------
    mark  = tap_aborts;
    mark2 = tap_starts;
    keep_tap_start();
    ate_poll(status);
    check(status[ATE_BUSY] && status[ATE_TAP_RUN], "TAP_RUN clear with a kept TAP start");
    ate_command(ATE_ABORT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && !status[ATE_LOCKOUT],
          "ATE abort of a kept TAP start refused");
    check(tap_aborts == mark + 1 && !tap_kept, "ATE abort did not cancel a kept TAP start");
    release_chain();
    check(!busy, "cancelled TAP start ran");

    mark = tap_aborts;
    keep_tap_start();
    #40ns;
    trst_n = 1'b0;
    wait_clk(10);
    check(tap_aborts == mark + 1 && !tap_kept, "TRST* did not cancel a kept TAP start");
    trst_n = 1'b1;
    wait_clk(10);
    check(!tap_abort, "TAP abort held after TRST* with no start kept");
    release_chain();
    check(!busy, "TAP start cancelled by TRST* ran");
    jtag_idle(1);

    mark = tap_aborts;
    keep_tap_start();
    set_ir(IR_BYPASS);
    jtag_reset_tms();
    wait_clk(20);
    check(tap_aborts == mark + 1 && !tap_kept, "Test-Logic-Reset did not cancel a kept TAP start");
    jtag_idle(1);
    release_chain();
    check(!busy, "TAP start cancelled by Test-Logic-Reset ran");

    mark = tap_aborts;
    keep_tap_start();
    release_chain();
    check(busy && source == SRC_TAP && tap_aborts == mark, "kept TAP start did not run");
    wait_run_end();
    check(tap_starts == mark2 + 4, "TAP starts not seen by the key-on manager");

    // ------------------------------------------------------------------------
    // Load commands and compression sessions
    // ------------------------------------------------------------------------
    set_ir(IR_ATE_CTRL);
    jtag_idle(2);
    ate_command(ATE_ENTER, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && cfg.comp_mode, "TAP session for the load");
    mark = load_cmds;
    write_err(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    wait_clk(4);
    check(load_cmds == mark, "APB load command taken in a session of the TAP");
    ate_command(ATE_EXIT, status);
    check(status[ATE_DONE] && !status[ATE_ERROR] && !cfg.comp_mode, "TAP session exit");
    write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    wait_clk(4);
    check(load_cmds == mark + 1, "APB load command refused after the TAP session");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_ENTER_MASK);
    set_ir(IR_REG_ACCESS);
    jtag_idle(2);
    tap_write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    check(load_cmds == mark + 2, "TAP load command refused in an APB session");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_EXIT_MASK);
    check(!cfg.comp_mode, "APB session exit");

    repeat (10) @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_tap: %0d errors", errors);
    end
    $display("tb_nsn_tap: %0d cycles", cycles);
    $display("PASS tb_nsn_tap");
    $finish;
  end

endmodule
