// Core port testbench shared state

package coreport_tb_pkg;
  import sp_pkg::*;

  localparam int TXNS = CORE_MAX_OUTSTANDING;
  localparam int ENGINE_IDS = 2 ** CORE_SNP_ID_BITS;

  // Test knobs, set by the test sequence
  int unsigned req_percent = 30;
  int unsigned illegal_percent = 2;
  int unsigned evict_percent = 10;
  int unsigned pool_lines = 64;
  int unsigned ack_delay_max = 4;
  int unsigned snoop_take_delay_max = 4;
  int unsigned snoop_answer_delay_max = 4;
  int unsigned snoop_credits = 4;
  int unsigned snoop_percent = 0;
  int unsigned snoop_recent_percent = 50;
  int unsigned bank_ready_percent = 80;
  int unsigned bank_delay_min = 4;
  int unsigned bank_delay_max = 20;
  int unsigned bank_error_percent = 2;
  int unsigned bank_grant_percent = 70;
  int unsigned engine_ready_percent = 80;
  int unsigned poison_percent = 0;
  logic [NUM_CORES-1:0] traffic_on = '0;
  int hot_core = -1;
  bit junk_in_reset = 0;
  bit reads_only = 0;
  bit writeback_first = 0;
  logic [MAX_BANKS-1:0] bank_stalled = '0;

  // Cycle counter, driven by the top
  longint cycle = 0;
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // A request as the core sent it, for checking at the bank
  typedef struct {
    core_op_e   op;
    core_txn_t  txn;
    line_addr_t addr;
    line_data_t data;
    poison_t    poison;
    longint     sent;
  } request_t;

  request_t expect_at_bank[NUM_CORES][MAX_BANKS][$];

  // A fill as the bank offered it, for checking at the core
  typedef struct {
    core_fill_kind_e kind;
    state_e          state;
    logic            error;
    poison_t         poison;
    line_data_t      data;
    int              bank;
    longint          offered;
    longint          taken;
  } fill_t;

  fill_t fill_expected[NUM_CORES][TXNS];
  bit fill_expected_valid[NUM_CORES][TXNS];

  // Fills that a bank sent and whose acknowledgment it waits for, by bank
  int ack_bank[NUM_CORES][TXNS];

  // Lines each core holds with a fill not yet acknowledged, and recently filled lines
  bit fill_out[NUM_CORES][line_addr_t];
  line_addr_t recent_fill[NUM_CORES][$];

  // Snoop answers as the core gave them, for checking at the engine
  typedef struct {
    line_addr_t addr;
    state_e     state;
    logic       has_data;
    line_data_t data;
    poison_t    poison;
  } answer_t;

  answer_t answers[NUM_CORES][$];

  // Snoops the port took from the engine, in order, for pairing with the answers
  typedef struct {
    int         id;
    line_addr_t addr;
  } issued_t;

  issued_t issued[NUM_CORES][$];

  // Illegal opcodes waiting for their error report
  line_addr_t illegal_addr[$];

  // Statistics
  longint requests_sent = 0;
  longint fills_done = 0;
  longint fill_beats = 0;
  longint snoops_sent = 0;
  longint snoops_answered = 0;
  longint snoops_held = 0;
  longint snoop_data_no_credit = 0;
  longint wb_done = 0;
  longint evicts_seen = 0;
  longint illegal_done = 0;
  longint request_latency_max = 0;
  longint request_latency_min = 1000;
  longint fill_latency_max = 0;
  longint fill_latency_min = 1000;
  longint other_latency_max = 0;
  longint wake_misses = 0;
  longint snoop_wb_race = 0;
  longint overtakes = 0;
  longint wb_poison_beats = 0;
  longint snoop_poison_beats = 0;

  function automatic line_addr_t pool_addr(int core, int unsigned index);
    return line_addr_t'((longint'(core + 1) << 24) | longint'(index));
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      data[i*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + ($urandom % (high - low + 1));
  endfunction

  // Forget everything in flight, as a reset of the node does
  function automatic void clear_all();
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < MAX_BANKS; b++) begin
        expect_at_bank[c][b].delete();
      end
      for (int t = 0; t < TXNS; t++) begin
        fill_expected_valid[c][t] = 0;
        ack_bank[c][t] = -1;
      end
      fill_out[c].delete();
      recent_fill[c].delete();
      answers[c].delete();
      issued[c].delete();
    end
    illegal_addr.delete();
  endfunction

endpackage
