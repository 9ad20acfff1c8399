// Coherence engine testbench state

package engine_tb_pkg;
  import sp_pkg::*;

  // Table size per bank and snoop places per core port, as documented
  localparam int ENTRIES_PER_BANK = 2;
  localparam int PORT_SLOTS = 4;

  localparam int TAG_BITS = sp_bank_pkg::ENGINE_TAG_BITS;
  localparam int TAGS = 2 ** TAG_BITS;
  localparam int LINES_PER_BANK = 24;
  localparam int LINE_BASE = 4096;

  typedef logic [NUM_CORES-1:0] core_mask_t;

  // One request as the bank model sends it
  typedef struct {
    int           tag;
    core_snp_op_e op;
    line_addr_t   addr;
    core_mask_t   cores;
  } request_t;

  // One request in flight, from acceptance to done
  typedef struct {
    int           bank;
    int           tag;
    core_snp_op_e op;
    line_addr_t   addr;
    core_mask_t   cores;
    core_mask_t   snooped;
    core_mask_t   answered;
    core_mask_t   shared;
    bit           dirty;
    line_data_t   data;
    poison_t      poison;
    longint       accept_cycle;
    longint       first_snoop_cycle;
    longint       last_answer_cycle;
    longint       snoop_cycle[NUM_CORES];
  } record_t;

  // What each core holds of one line
  typedef struct {
    state_e     state[NUM_CORES];
    line_data_t data;
    poison_t    poison;
  } line_t;

  // Scoreboard
  record_t records[int];
  int line_owner[line_addr_t];
  bit line_busy[line_addr_t];
  line_t lines[line_addr_t];
  int in_table;
  int bank_in_table[MAX_BANKS];

  // Requests waiting in each bank model, and the tags they hold
  request_t bank_queue[MAX_BANKS][$];
  bit tag_busy[MAX_BANKS][TAGS];
  int busy_tags[MAX_BANKS];

  // Knobs
  bit random_requests;
  int request_percent = 30;
  int empty_percent = 5;
  bit cores_required;
  int ready_percent = 100;
  int delay_min;
  int delay_max = 4;
  bit answer_hold;
  int slow_core = -1;
  int slow_delay;

  // Results
  longint cycle;
  int errors;
  int accepts;
  int dones;
  int dirty_dones;
  int poison_dones;
  int shared_dones;
  int snoops_sent;
  int answers_taken;
  longint done_cycle[MAX_BANKS][TAGS];
  longint accept_cycle_of[MAX_BANKS][TAGS];
  longint answer_cycle[NUM_CORES];
  longint snoop_history[NUM_CORES][$];
  int last_first_snoop;
  int last_done_latency;
  int first_snoop_min = 1 << 30;
  int first_snoop_max;
  int done_latency_min = 1 << 30;
  int done_latency_max;

  function automatic int key(int bank, int tag);
    return bank * TAGS + tag;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      value[w*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Give a line a legal MESI spread over the cores
  function automatic void scatter_line(line_addr_t addr);
    line_t line;
    int    pick;
    int    owner;
    owner = $urandom_range(NUM_CORES - 1);
    pick  = $urandom_range(99);
    for (int c = 0; c < NUM_CORES; c++) begin
      line.state[c] = STATE_I;
    end
    line.data = random_line();
    line.poison = ($urandom_range(99) < 25) ? poison_t'($urandom_range(3, 1)) : '0;
    if (pick < 35) begin
      line.state[owner] = STATE_M;
    end else if (pick < 50) begin
      line.state[owner] = STATE_E;
    end else if (pick < 85) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if ($urandom_range(1) == 1) begin
          line.state[c] = STATE_S;
        end
      end
    end
    lines[addr] = line;
  endfunction

  function automatic void set_line(line_addr_t addr, state_e state[NUM_CORES], line_data_t data);
    line_t line;
    line.state  = state;
    line.data   = data;
    line.poison = '0;
    lines[addr] = line;
  endfunction

  // Queue a request at a bank model, reserving its tag and line
  function automatic void push_request(int bank, int tag, core_snp_op_e op, line_addr_t addr,
                                       core_mask_t cores);
    request_t request;
    if (tag_busy[bank][tag]) begin
      fail($sformatf("bank %0d test pushed busy tag %0d", bank, tag));
    end
    request = '{tag: tag, op: op, addr: addr, cores: cores};
    tag_busy[bank][tag] = 1'b1;
    busy_tags[bank]++;
    line_busy[addr] = 1'b1;
    bank_queue[bank].push_back(request);
  endfunction

  function automatic bit banks_idle();
    for (int b = 0; b < MAX_BANKS; b++) begin
      if (bank_queue[b].size() != 0 || busy_tags[b] != 0) begin
        return 1'b0;
      end
    end
    return in_table == 0;
  endfunction

  function automatic line_addr_t bank_line(int bank, int index, int banks);
    return line_addr_t'((LINE_BASE + index) * banks + bank);
  endfunction

  // Forget everything in flight, as a reset of the cache side does
  function automatic void clear_flight();
    records.delete();
    line_owner.delete();
    line_busy.delete();
    in_table = 0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      bank_in_table[b] = 0;
      bank_queue[b].delete();
      busy_tags[b] = 0;
      for (int t = 0; t < TAGS; t++) begin
        tag_busy[b][t] = 1'b0;
      end
    end
  endfunction

endpackage
