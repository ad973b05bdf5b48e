// ============================================================================
// tb_mem_model.sv : memory with spares and injected faults
// ============================================================================

module tb_mem_model #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 16,
    parameter int unsigned COL_MUX    = 1,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned SPARE_COLS = 1,
    parameter bit          DUAL_PORT  = 1'b0,
    localparam int unsigned WORDS     = DEPTH + SPARE_ROWS * COL_MUX,
    localparam int unsigned PAW       = $clog2(WORDS),
    localparam int unsigned PW        = WIDTH + SPARE_COLS
) (
    input  logic           i_clk,
    input  logic           i_ce,
    input  logic           i_we,
    input  logic [PAW-1:0] i_waddr,
    input  logic [PAW-1:0] i_raddr,
    input  logic [ PW-1:0] i_wdata,
    output logic [ PW-1:0] o_rdata
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [PW-1:0] mem_r  [WORDS];
  logic [PW-1:0] rdata_r;

  assign o_rdata = rdata_r;

  // ==========================================================================
  // Fault lists
  // ==========================================================================
  typedef struct {
    int unsigned word;
    int unsigned bit_index;
    logic        value;
  } stuck_t;

  typedef struct {
    int unsigned word;
    int unsigned bit_index;
    bit          rising;
  } transition_t;

  typedef struct {
    int unsigned aggr_word;
    int unsigned aggr_bit;
    bit          rising;
    int unsigned victim_word;
    int unsigned victim_bit;
    logic        value;
  } coupling_t;

  typedef struct {
    int unsigned from_word;
    int unsigned to_word;
  } decoder_t;

  stuck_t      stuck_faults      [$];
  transition_t transition_faults [$];
  coupling_t   coupling_faults   [$];
  decoder_t    decoder_faults    [$];

  function automatic void check_cell(input string kind, input int unsigned word,
                                     input int unsigned bit_index);
    if (word >= WORDS || bit_index >= PW) begin
      $fatal(1, "%m: %s fault at word %0d IO %0d outside %0d x %0d", kind, word, bit_index, WORDS, PW);
    end
  endfunction

  task automatic add_sa(input int unsigned word, input int unsigned bit_index, input logic value);
    check_cell("SA", word, bit_index);
    stuck_faults.push_back('{word, bit_index, value});
  endtask

  task automatic add_tf(input int unsigned word, input int unsigned bit_index, input bit rising);
    check_cell("TF", word, bit_index);
    transition_faults.push_back('{word, bit_index, rising});
  endtask

  task automatic add_cf(input int unsigned aggr_word, input int unsigned aggr_bit, input bit rising,
                        input int unsigned victim_word, input int unsigned victim_bit,
                        input logic value);
    check_cell("CF aggressor", aggr_word, aggr_bit);
    check_cell("CF victim", victim_word, victim_bit);
    coupling_faults.push_back('{aggr_word, aggr_bit, rising, victim_word, victim_bit, value});
  endtask

  task automatic add_af(input int unsigned from_word, input int unsigned to_word);
    check_cell("AF", from_word, 0);
    check_cell("AF", to_word, 0);
    decoder_faults.push_back('{from_word, to_word});
  endtask

  task automatic clear_faults();
    stuck_faults.delete();
    transition_faults.delete();
    coupling_faults.delete();
    decoder_faults.delete();
  endtask

  function automatic int unsigned fault_count();
    return stuck_faults.size() + transition_faults.size() + coupling_faults.size() +
        decoder_faults.size();
  endfunction

  // ==========================================================================
  // Access rules
  // ==========================================================================
  // The last decoder fault added for a word wins
  function automatic int unsigned decoded(input int unsigned word);
    int unsigned target = word;
    foreach (decoder_faults[k]) begin
      if (decoder_faults[k].from_word == word) target = decoder_faults[k].to_word;
    end
    return target;
  endfunction

  function automatic logic [PW-1:0] sensed(input int unsigned word);
    logic [PW-1:0] data = mem_r[word];
    foreach (stuck_faults[k]) begin
      if (stuck_faults[k].word == word) data[stuck_faults[k].bit_index] = stuck_faults[k].value;
    end
    return data;
  endfunction

  // A cell of unknown content makes no known transition, so a transition
  // fault lets the write through and a coupling aggressor does not fire.
  task automatic store(input int unsigned word, input logic [PW-1:0] data);
    logic [PW-1:0] old_word = mem_r[word];
    logic [PW-1:0] new_word = data;

    foreach (transition_faults[k]) begin
      if (transition_faults[k].word == word) begin
        int unsigned b = transition_faults[k].bit_index;
        if (old_word[b] === !transition_faults[k].rising && data[b] === transition_faults[k].rising) begin
          new_word[b] = old_word[b];
        end
      end
    end
    mem_r[word] = new_word;

    foreach (coupling_faults[k]) begin
      if (coupling_faults[k].aggr_word == word) begin
        int unsigned b = coupling_faults[k].aggr_bit;
        if (old_word[b] === !coupling_faults[k].rising && new_word[b] === coupling_faults[k].rising) begin
          mem_r[coupling_faults[k].victim_word][coupling_faults[k].victim_bit] =
              coupling_faults[k].value;
        end
      end
    end
  endtask

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Reads sample old_word the write of the same cycle
  always @(posedge i_clk) begin
    logic [PW-1:0] read_data;
    bit            do_read;
    bit            do_write;

    do_write = i_ce === 1'b1 && i_we === 1'b1;
    do_read  = i_ce === 1'b1 && (DUAL_PORT || i_we === 1'b0);

    if ($isunknown(i_ce) || (i_ce === 1'b1 && $isunknown(i_we))) begin
      foreach (mem_r[w]) mem_r[w] = 'x;
      rdata_r <= 'x;
    end else begin
      if (do_read) begin
        if ($isunknown(i_raddr) || int'(i_raddr) >= WORDS) begin
          read_data = 'x;
        end else begin
          read_data = sensed(decoded(int'(i_raddr)));
        end
        rdata_r <= read_data;
      end
      if (do_write) begin
        if ($isunknown(i_waddr)) begin
          foreach (mem_r[w]) mem_r[w] = 'x;
        end else if (int'(i_waddr) < WORDS) begin
          store(decoded(int'(i_waddr)), i_wdata);
        end
      end
    end
  end

  // ==========================================================================
  // Enable probe
  // ==========================================================================
  longint unsigned ce_count = 0;
  longint unsigned write_count = 0;
  longint unsigned ce_unknown_count = 0;

  always @(posedge i_clk) begin
    if ($isunknown(i_ce)) ce_unknown_count++;
    else if (i_ce) ce_count++;
    if (i_ce === 1'b1 && i_we === 1'b1) write_count++;
  end

endmodule
