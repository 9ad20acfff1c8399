// Top-level testbench definitions

package sp_top_tb_pkg;
  import sp_pkg::*;

  localparam int MAX_NODES = 4;
  localparam int CORE_SLOTS = MAX_NODES * NUM_CORES;
  localparam int WORD_BITS = 64;
  localparam int WORDS_PER_LINE = LINE_BITS / WORD_BITS;
  localparam int MAX_LINK_DELAY = 12;
  localparam int HISTORY_DEPTH = 24;
  localparam int CORE_CREDITS = 4;
  localparam int MAX_SNOOPS_AT_CORE = 4;

  // Backpressure phases
  typedef enum int {
    PHASE_FULL_RATE = 0,
    PHASE_RANDOM    = 1,
    PHASE_HOLD      = 2
  } bp_phase_e;

  // Core BFM commands
  typedef enum int {
    CMD_RD_SHARED,
    CMD_RD_UNIQUE,
    CMD_UPGRADE,
    CMD_WB_DIRTY,
    CMD_EVICT_CLEAN,
    CMD_STORE,
    CMD_LOAD,
    CMD_DROP,
    CMD_READ,
    CMD_RAW
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e  kind;
    line_addr_t addr;
    logic [2:0] raw_op;
  } cmd_t;

  // Random traffic weights, one per action
  typedef enum int {
    ACT_RD_SHARED,
    ACT_RD_UNIQUE,
    ACT_UPGRADE,
    ACT_WB_DIRTY,
    ACT_EVICT_CLEAN,
    ACT_STORE,
    ACT_LOAD,
    ACT_DROP,
    NUM_ACTIONS
  } action_e;

  // One ring link bundle
  typedef struct packed {
    flit_t                  flit;
    logic                   valid;
    msg_class_e             flit_class;
    logic                   last;
    logic [NUM_CLASSES-1:0] credit;
    logic                   wake;
    logic                   ready;
  } link_bundle_t;

  // Run state shared by every model
  longint unsigned cycle;
  longint unsigned progress_cycle;
  bp_phase_e bp_phase;
  bit verbose;
  bit ring_build;
  size_e cache_size;
  int errors;
  string first_error;
  longint unsigned store_counter;

  // Core BFM controls and results, indexed by node * NUM_CORES + core
  cmd_t cmd_q[CORE_SLOTS][$];
  line_addr_t pool[CORE_SLOTS][$];
  bit random_on[CORE_SLOTS];
  int random_rate[CORE_SLOTS];
  int weight[CORE_SLOTS][NUM_ACTIONS];
  int snoop_credits[CORE_SLOTS];
  int ack_delay_max[CORE_SLOTS];
  int snoop_delay_max[CORE_SLOTS];
  bit snoop_keeps_shared[CORE_SLOTS];
  bit drop_after_fill[CORE_SLOTS];
  bit store_after_fill[CORE_SLOTS];
  bit wb_after_store[CORE_SLOTS];
  int expected_errors[CORE_SLOTS];

  int outstanding[CORE_SLOTS];
  int snoops_open[CORE_SLOTS];
  int requests_sent[CORE_SLOTS];
  int fills_done[CORE_SLOTS];
  int grants_done[CORE_SLOTS];
  int wb_comps_done[CORE_SLOTS];
  int error_fills[CORE_SLOTS];
  int snoops_seen[CORE_SLOTS];
  int stores_done[CORE_SLOTS];
  int loads_done[CORE_SLOTS];
  longint unsigned fill_beats[CORE_SLOTS];
  longint unsigned data_beats[CORE_SLOTS];
  longint unsigned wdata_beats[CORE_SLOTS];
  state_e last_fill_state[CORE_SLOTS];
  core_fill_kind_e last_fill_kind[CORE_SLOTS];
  poison_t last_fill_poison[CORE_SLOTS];
  logic last_fill_error[CORE_SLOTS];
  int last_latency[CORE_SLOTS];
  int latency_min[CORE_SLOTS];
  int latency_max[CORE_SLOTS];
  longint unsigned latency_sum[CORE_SLOTS];
  int latency_count[CORE_SLOTS];
  longint unsigned active_rise_cycle[CORE_SLOTS];
  longint unsigned first_credit_cycle[CORE_SLOTS];
  longint unsigned first_request_cycle[CORE_SLOTS];
  bit core_active_seen[CORE_SLOTS];
  int requests_dropped[CORE_SLOTS];
  bit snoop_hold[CORE_SLOTS];
  int poisoned_wb_beats[CORE_SLOTS];
  int poisoned_snoop_beats[CORE_SLOTS];

  // A store writes this word instead of a random one while store_word_set is high
  bit store_word_set[CORE_SLOTS];
  int store_word_index[CORE_SLOTS];

  // I/O master commands and results, indexed by node
  typedef enum int {
    IO_READ,
    IO_WRITE
  } io_kind_e;

  typedef struct {
    io_kind_e              kind;
    logic [IO_ID_BITS-1:0] id;
    line_addr_t            addr;
    line_data_t            data;
    byte_mask_t            mask;
  } io_cmd_t;

  io_cmd_t io_cmd_q[MAX_NODES][$];
  int io_open[MAX_NODES];
  int io_reads_done[MAX_NODES];
  int io_writes_done[MAX_NODES];
  line_data_t io_last_read[MAX_NODES];

  // AXI4 burst kinds and responses
  localparam logic [1:0] AXI_FIXED = 2'b00;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [1:0] AXI_WRAP = 2'b10;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;
  localparam int IO_LANES = IO_DATA_BITS / 8;
  localparam int IO_SEARCH_DEPTH = 6;

  typedef logic [IO_DATA_BITS-1:0] io_beat_t;
  typedef logic [IO_LANES-1:0] io_strb_t;

  // One AXI burst of any kind, size and length, with the response it must get
  typedef struct {
    io_kind_e              kind;
    logic [IO_ID_BITS-1:0] id;
    logic [PA_BITS-1:0]    addr;
    int                    len;
    int                    size;
    logic [1:0]            burst;
    bit                    lock;
    io_beat_t              data[$];
    io_strb_t              strb[$];
    logic [1:0]            resp;
    logic [1:0]            beat_resp[$];
    bit                    dropped;
    bit                    after_responses;
  } io_burst_t;

  // The part of a burst that falls in one line
  typedef struct {
    line_addr_t addr;
    line_data_t data;
    byte_mask_t mask;
    int         first_version;
  } io_line_op_t;

  io_burst_t io_burst_q[MAX_NODES][$];
  int io_first_take_edge[MAX_NODES];

  // Address of beat n of a burst, as AXI4 defines it
  function automatic logic [PA_BITS-1:0] io_beat_addr(io_burst_t burst, int n);
    longint unsigned bytes = longint'(1) << burst.size;
    longint unsigned start = longint'(burst.addr);
    longint unsigned aligned = start & ~(bytes - 1);
    longint unsigned wrap_bytes = bytes * longint'(burst.len);
    longint unsigned lower = start & ~(wrap_bytes - 1);
    longint unsigned addr;
    if (burst.burst == AXI_FIXED || n == 0) return burst.addr;
    addr = aligned + longint'(n) * bytes;
    if (burst.burst == AXI_WRAP && addr >= lower + wrap_bytes) addr -= wrap_bytes;
    return PA_BITS'(addr);
  endfunction

  // Byte lanes that beat n carries
  function automatic io_strb_t io_beat_lanes(io_burst_t burst, int n);
    longint unsigned bytes = longint'(1) << burst.size;
    longint unsigned addr = longint'(io_beat_addr(burst, n));
    int first = int'(addr % longint'(IO_LANES));
    int last = int'(((addr & ~(bytes - 1)) + bytes - 1) % longint'(IO_LANES));
    io_strb_t lanes = '0;
    for (int lane = first; lane <= last; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Split a burst into its line operations in beat order. A read beat opens an operation on a new
  // line or on a lower address (a wrap), a write beat on a new line, and a read beat carries the
  // whole half line that holds its address.
  function automatic void io_split(io_burst_t burst, io_beat_t data[$], io_strb_t strb[$],
                                   ref io_line_op_t ops[$]);
    logic [PA_BITS-1:0] previous = '0;
    ops.delete();
    for (int n = 0; n < burst.len; n++) begin
      logic [PA_BITS-1:0] addr = io_beat_addr(burst, n);
      logic [PA_BITS-1:0] base = addr & ~PA_BITS'(IO_LANES - 1);
      io_strb_t lanes = (burst.kind == IO_READ) ? '1 : io_beat_lanes(burst, n);
      line_addr_t line = base[PA_BITS-1:LINE_OFFSET_BITS];
      bit open_new = n == 0 || line != ops[ops.size()-1].addr;
      if (burst.kind == IO_READ && addr < previous) open_new = 1;
      if (burst.kind == IO_WRITE && n < strb.size()) lanes &= strb[n];
      if (open_new) ops.push_back('{addr: line, data: '0, mask: '0, first_version: 0});
      for (int lane = 0; lane < IO_LANES; lane++) begin
        int byte_index = int'(base[LINE_OFFSET_BITS-1:0]) + lane;
        if (!lanes[lane]) continue;
        ops[ops.size()-1].mask[byte_index] = 1'b1;
        if (n < data.size()) ops[ops.size()-1].data[byte_index*8+:8] = data[n][lane*8+:8];
      end
      previous = addr;
    end
  endfunction

  // Whether the port serves a burst, or answers it with an error and no ring message
  function automatic logic [1:0] io_expected_resp(io_burst_t burst);
    if (burst.addr >= (PA_BITS'(1) << MEM_PA_BITS)) return AXI_DECERR;
    if (burst.burst == AXI_FIXED || burst.burst == 2'b11 || burst.size > $clog2(IO_LANES))
      return AXI_SLVERR;
    if (burst.burst == AXI_WRAP && !(burst.len inside {2, 4, 8, 16})) return AXI_SLVERR;
    return AXI_OKAY;
  endfunction

  // Poison per half line after a write of the bytes in a mask. A half written in part keeps its
  // old poison, because its other bytes are merged from the stored data.
  function automatic poison_t merged_poison(poison_t stored, byte_mask_t mask, poison_t written);
    poison_t poison = stored;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      logic [BEAT_BYTES-1:0] lanes = mask[beat*BEAT_BYTES+:BEAT_BYTES];
      if (lanes == '1) poison[beat] = written[beat];
      else if (lanes != '0) poison[beat] = stored[beat] | written[beat];
    end
    return poison;
  endfunction

  // Memory model contents, controls and logs, indexed by node
  line_data_t mem_data[MAX_NODES][line_addr_t];
  poison_t mem_poison[MAX_NODES][line_addr_t];
  bit mem_read_error[line_addr_t];
  bit mem_write_error[line_addr_t];
  int mem_latency_min;
  int mem_latency_max;
  int mem_reads[MAX_NODES];
  int mem_writes[MAX_NODES];
  int mem_reads_open[MAX_NODES];
  int mem_writes_open[MAX_NODES];
  line_addr_t mem_read_log[MAX_NODES][$];
  line_addr_t mem_write_log[MAX_NODES][$];

  // Ring monitor counts, indexed by link (node * 2 + direction)
  int link_messages[2 * MAX_NODES];
  int link_flits[2 * MAX_NODES];
  int link_snoops[2 * MAX_NODES];
  int link_retries[2 * MAX_NODES];
  int link_io_retries[2 * MAX_NODES];
  int link_io_reserved[2 * MAX_NODES];
  line_addr_t wb_lines_sent[$];

  // Snoop test controls and counters, indexed by core slot or node
  bit ack_hold[CORE_SLOTS];
  longint unsigned last_ack_cycle[CORE_SLOTS];
  longint unsigned last_fill_cycle[CORE_SLOTS];
  int snoops_on_upgrade[CORE_SLOTS];
  int snoops_from_wb[CORE_SLOTS];
  int snoop_beats_no_credit[CORE_SLOTS];
  bit mem_read_hold[MAX_NODES];
  bit mem_write_hold[MAX_NODES];
  bit skip_illegal[CORE_SLOTS];
  int commands_skipped[CORE_SLOTS];
  bit wdata_credit_hold[CORE_SLOTS];

  // Snoops taken by the core models, in arrival order
  typedef struct {
    longint unsigned cycle;
    int              slot;
    core_snp_op_e    op;
    line_addr_t      addr;
  } core_snoop_t;

  core_snoop_t core_snoop_log[$];
  bit core_snoop_log_on;

  // Snoops taken and answered at each node's snoop responder, logged by a bound probe
  typedef struct {
    longint unsigned cycle;
    bit              answer;
    msg_hdr_t        header;
  } responder_event_t;

  responder_event_t responder_log[$];
  bit responder_log_on;

  // Report a check that failed
  function automatic void tb_error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic int slot_of(int node, int core);
    return node * NUM_CORES + core;
  endfunction

  // Home of a line in this build
  function automatic int home_node(line_addr_t addr);
    return ring_build ? int'(home_of(addr)) : 0;
  endfunction

  // Initial memory contents, a function of the address alone
  function automatic line_data_t initial_line(line_addr_t addr);
    line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      data[w*WORD_BITS+:WORD_BITS] = {8'hC5, 8'(w), 8'h00, addr};
    end
    return data;
  endfunction

  // Value of one store, unique across the run
  function automatic logic [WORD_BITS-1:0] store_word(int node, int core);
    store_counter++;
    return {8'h5D, 6'd0, 2'(node), 5'd0, 3'(core), 40'(store_counter)};
  endfunction

  // Current memory contents of a line at its home
  function automatic line_data_t memory_line(line_addr_t addr);
    int home = home_node(addr);
    if (mem_data[home].exists(addr)) return mem_data[home][addr];
    return initial_line(addr);
  endfunction

  // Compose a line address from its home, bank, free set bits and tag
  function automatic line_addr_t make_line(int home, int bank, int set_free, int tag);
    line_addr_t addr = '0;
    int bank_bits = cfg_bank_bits(cache_size);
    int set_bits = cfg_set_bits(cache_size);
    int free_bit = 0;
    for (int b = 0; b < bank_bits; b++) addr[b] = bank[b];
    for (int b = bank_bits; b < bank_bits + set_bits; b++) begin
      if (b == HOME_LSB || b == HOME_LSB + 1) continue;
      addr[b] = set_free[free_bit];
      free_bit++;
    end
    addr[HOME_LSB+:NODE_BITS] = home[NODE_BITS-1:0];
    addr = addr | (line_addr_t'(tag) << (bank_bits + set_bits));
    return addr;
  endfunction

  function automatic string state_name(state_e state);
    case (state)
      STATE_I: return "I";
      STATE_S: return "S";
      STATE_E: return "E";
      default: return "M";
    endcase
  endfunction

  // Pick one of two strings, since a conditional operator pads the shorter literal
  function automatic string pick(bit choice, string if_set, string if_clear);
    if (choice) return if_set;
    return if_clear;
  endfunction

  function automatic string slot_name(int slot);
    return $sformatf("node %0d core %0d", slot / NUM_CORES, slot % NUM_CORES);
  endfunction

  // Transaction-level coherence reference model
  class sp_top_ref_model;
    line_data_t latest[line_addr_t];
    line_data_t versions[line_addr_t][$];
    int memory_version[line_addr_t];
    logic [2*CORE_SLOTS-1:0] holders[line_addr_t];
    string history[line_addr_t][$];
    poison_t poisoned[line_addr_t];
    int checked_fills;
    int checked_loads;
    int checked_snoop_data;
    int checked_memory_writes;
    int checked_invalidations;

    // Newest value of a line in its serialization order
    function line_data_t value(line_addr_t addr);
      if (latest.exists(addr)) return latest[addr];
      return memory_line(addr);
    endfunction

    // Poison of the newest value, per beat
    function poison_t poison_of(line_addr_t addr);
      if (poisoned.exists(addr)) return poisoned[addr];
      return '0;
    endfunction

    // A test that poisons a line behind the model's back names the beats here
    function void poison_source(line_addr_t addr, poison_t poison, string why);
      poisoned[addr] = poison_of(addr) | poison;
      note(addr, $sformatf("poisoned on beats %b (%s)", poisoned[addr], why));
    endfunction

    // Poison seen with data must be exactly the newest value's, since poison never turns into
    // good data and good data never turns poisoned
    function void check_poison(line_addr_t addr, poison_t poison, string what);
      poison_t expected = poison_of(addr);
      if ((expected & ~poison) != '0)
        fail(addr, $sformatf(
             "%s has poison %b, the line is poisoned on beats %b", what, poison, expected));
      else if ((poison & ~expected) != '0)
        fail(addr, $sformatf(
             "%s has poison %b, the line is clean on beats %b", what, poison, ~expected));
    endfunction

    function void note(line_addr_t addr, string text);
      history[addr].push_back($sformatf("[%0d] %s", cycle, text));
      if (history[addr].size() > HISTORY_DEPTH) void'(history[addr].pop_front());
      if (verbose) $display("[%0d] line %h: %s", cycle, addr, text);
    endfunction

    function void dump(line_addr_t addr);
      $display("  history of line %h (newest last):", addr);
      foreach (history[addr][i]) $display("    %s", history[addr][i]);
    endfunction

    function void fail(line_addr_t addr, string message);
      tb_error($sformatf("line %h: %s", addr, message));
      if (errors <= 5) dump(addr);
    endfunction

    function state_e state_of(line_addr_t addr, int slot);
      if (!holders.exists(addr)) return STATE_I;
      return state_e'(holders[addr][2*slot+:2]);
    endfunction

    // Check one writer or many readers over every core of every node
    function void check_single_writer(line_addr_t addr);
      int readers = 0;
      int writers = 0;
      for (int slot = 0; slot < CORE_SLOTS; slot++) begin
        state_e state = state_of(addr, slot);
        if (state == STATE_S) readers++;
        if (state == STATE_E || state == STATE_M) writers++;
      end
      if (writers > 1 || (writers == 1 && readers > 0))
        fail(addr, $sformatf(
             "%0d cores hold it writable while %0d more hold it shared", writers, readers));
    endfunction

    function void set_state(line_addr_t addr, int slot, state_e state);
      if (!holders.exists(addr)) holders[addr] = '0;
      holders[addr][2*slot+:2] = state;
      check_single_writer(addr);
    endfunction

    function string version_name(line_addr_t addr, line_data_t data);
      if (versions.exists(addr)) begin
        for (int i = versions[addr].size() - 1; i >= 0; i--)
        if (versions[addr][i] == data) return $sformatf("version %0d", i);
      end
      if (data == initial_line(addr)) return "the initial value";
      return "a value the line never held";
    endfunction

    function void add_version(line_addr_t addr, line_data_t data);
      if (!versions.exists(addr)) versions[addr].push_back(value(addr));
      versions[addr].push_back(data);
      latest[addr] = data;
    endfunction

    // Compare data seen by a core with the newest value, beat by beat
    function bit agrees(line_addr_t addr, line_data_t data, poison_t poison, string what);
      line_data_t expected = value(addr);
      if (io_write_seen(addr, data, poison)) return 1;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        if (poison[beat]) continue;
        if (data[beat*BEAT_BITS+:BEAT_BITS] != expected[beat*BEAT_BITS+:BEAT_BITS]) begin
          fail(addr, $sformatf(
               "%s beat %0d holds %s, expected %s",
               what,
               beat,
               version_name(
                   addr, data
               ),
               version_name(
                   addr, expected
               )
               ));
          return 0;
        end
      end
      return 1;
    endfunction

    // Data or grant fill seen by a core
    function void fill(int slot, line_addr_t addr, core_fill_kind_e kind, state_e state,
                       line_data_t data, poison_t poison);
      note(addr, $sformatf(
           "%s %s fill %s",
           slot_name(
               slot
           ),
           pick(
               kind == CORE_FILL_GRANT, "grant", "data"
           ),
           state_name(
               state
           )
           ));
      if (kind == CORE_FILL_DATA) begin
        void'(agrees(addr, data, poison, $sformatf("data fill to %s", slot_name(slot))));
        check_poison(addr, poison, $sformatf("data fill to %s", slot_name(slot)));
        checked_fills++;
      end else if (state_of(addr, slot) != STATE_S) begin
        fail(addr, $sformatf(
             "grant to %s, which holds it in %s", slot_name(slot), state_name(state_of(addr, slot))
             ));
      end
      set_state(addr, slot, state);
    endfunction

    // Store of one word by a core holding the line writable
    function void store(int slot, line_addr_t addr, int word, logic [WORD_BITS-1:0] data);
      line_data_t line = value(addr);
      state_e state = state_of(addr, slot);
      if (state != STATE_E && state != STATE_M)
        fail(addr, $sformatf("store by %s in %s", slot_name(slot), state_name(state)));
      line[word*WORD_BITS+:WORD_BITS] = data;
      add_version(addr, line);
      note(addr, $sformatf(
           "%s store word %0d, version %0d", slot_name(slot), word, versions[addr].size() - 1));
      set_state(addr, slot, STATE_M);
    endfunction

    function void load(int slot, line_addr_t addr, line_data_t data, poison_t poison);
      if (state_of(addr, slot) == STATE_I)
        fail(addr, $sformatf("load by %s, which does not hold it", slot_name(slot)));
      void'(agrees(addr, data, poison, $sformatf("load by %s", slot_name(slot))));
      check_poison(addr, poison, $sformatf("load by %s", slot_name(slot)));
      checked_loads++;
    endfunction

    // Snoop answer, with the dirty line when the core had one
    function void snoop_answer(int slot, line_addr_t addr, core_snp_op_e op, state_e state,
                               bit has_data, line_data_t data, poison_t poison);
      note(addr, $sformatf(
           "%s answers %s with %s%s",
           slot_name(
               slot
           ),
           pick(
               op == CORE_SNP_INV, "SnpInv", "SnpShared"
           ),
           state_name(
               state
           ),
           pick(
               has_data, " and data", ""
           )
           ));
      if (has_data) begin
        void'(agrees(addr, data, poison, $sformatf("snoop data from %s", slot_name(slot))));
        check_poison(addr, poison, $sformatf("snoop data from %s", slot_name(slot)));
        checked_snoop_data++;
      end
      set_state(addr, slot, state);
    endfunction

    function void drop(int slot, line_addr_t addr, string why);
      note(addr, $sformatf("%s drops it (%s)", slot_name(slot), why));
      set_state(addr, slot, STATE_I);
    endfunction

    // A node that answered SnpInv with I must have taken the line from every one of its cores
    function void node_invalidated(int node, line_addr_t addr, string why);
      note(addr, $sformatf("node %0d answered SnpInv with I (%s)", node, why));
      checked_invalidations++;
      for (int core = 0; core < NUM_CORES; core++) begin
        int slot = slot_of(node, core);
        if (state_of(addr, slot) != STATE_I)
          fail(addr, $sformatf(
               "%s still holds it in %s after its node answered SnpInv (%s)",
               slot_name(
                   slot
               ),
               state_name(
                   state_of(addr, slot)
               ),
               why
               ));
      end
    endfunction

    function void writeback(int slot, line_addr_t addr, line_data_t data, poison_t poison);
      if (state_of(addr, slot) != STATE_M)
        fail(addr, $sformatf(
             "WbDirty from %s in %s", slot_name(slot), state_name(state_of(addr, slot))));
      void'(agrees(addr, data, poison, $sformatf("WbDirty data from %s", slot_name(slot))));
      check_poison(addr, poison, $sformatf("WbDirty data from %s", slot_name(slot)));
      drop(slot, addr, "WbDirty");
    endfunction

    // Memory write at the home, which must be a value in the line's order, never an older one
    function void memory_write(int node, line_addr_t addr, line_data_t data, byte_mask_t mask,
                               poison_t poison);
      int index = -1;
      note(addr, $sformatf("memory write at node %0d, mask %h, poison %b", node, mask, poison));
      checked_memory_writes++;

      // Check a masked write, which only a WrPtl makes, for the poison that a WrPtl never carries
      if (mask != '1) begin
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          if (mask[beat*BEAT_BYTES+:BEAT_BYTES] != '0 && poison[beat])
            fail(addr, $sformatf(
                 "masked memory write at node %0d, mask %h, carries poison %b", node, mask, poison
                 ));
        end
        return;
      end
      if (poison != '0) begin
        void'(io_write_seen(addr, data, poison));
        check_poison(addr, poison, $sformatf("memory write at node %0d", node));
        return;
      end
      if (!versions.exists(addr)) versions[addr].push_back(value(addr));
      for (int i = versions[addr].size() - 1; i >= 0; i--) begin
        if (versions[addr][i] == data) begin
          index = i;
          break;
        end
      end
      if (index < 0 && io_write_seen(addr, data, '0)) index = versions[addr].size() - 1;

      // A clean write of the newest value, or of data no version held, must not drop poison
      if ((index < 0 || index == versions[addr].size() - 1) && poison_of(addr) != '0) begin
        fail(addr, $sformatf(
             "memory write at node %0d is clean, the line is poisoned on beats %b",
             node,
             poison_of(
                 addr
             )
             ));
        return;
      end
      if (index < 0) begin
        fail(addr, "memory written with a value the line never held");
        return;
      end
      if (memory_version.exists(addr) && index < memory_version[addr])
        fail(addr, $sformatf(
             "memory version %0d written over version %0d", index, memory_version[addr]));
      memory_version[addr] = index;
    endfunction

    // I/O writes accepted at a port and not yet known to be ordered at the home, oldest first
    typedef struct {
      int                    node;
      logic [IO_ID_BITS-1:0] id;
      line_addr_t            addr;
      line_data_t            data;
      byte_mask_t            mask;
      int                    serial;
      int                    number;
    } io_write_t;

    io_write_t io_pending[$];
    int checked_io_reads;
    int checked_io_bytes;
    int io_writes_started;

    function line_data_t merged(line_addr_t addr, line_data_t data, byte_mask_t mask);
      return merge_into(value(addr), data, mask);
    endfunction

    function line_data_t merge_into(line_data_t line, line_data_t data, byte_mask_t mask);
      for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) line[b*8+:8] = data[b*8+:8];
      return line;
    endfunction

    function void io_write_start(int node, logic [IO_ID_BITS-1:0] id, line_addr_t addr,
                                 line_data_t data, byte_mask_t mask, int serial = 0);

      // Pin the line's value now, because the write can reach memory before the model orders it
      if (!latest.exists(addr)) latest[addr] = value(addr);
      if (!versions.exists(addr)) versions[addr].push_back(latest[addr]);
      io_writes_started++;
      io_pending.push_back('{node: node, id: id, addr: addr, data: data, mask: mask,
                           serial: serial, number: io_writes_started});
      note(addr, $sformatf("I/O write from node %0d ID %0d accepted, mask %h", node, id, mask));
    endfunction

    function int io_pending_for(line_addr_t addr);
      int count = 0;
      foreach (io_pending[i]) if (io_pending[i].addr == addr) count++;
      return count;
    endfunction

    // Apply an ordered I/O write, which clears the poison of a half only where it covers all of it
    function void apply_io_write(io_write_t write, string why);
      poison_t poison = merged_poison(poison_of(write.addr), write.mask, '0);
      if (poison != poison_of(write.addr))
        note(write.addr, $sformatf("I/O write leaves poison %b", poison));
      if (poison == '0) poisoned.delete(write.addr);
      else poisoned[write.addr] = poison;
      add_version(write.addr, merged(write.addr, write.data, write.mask));
      note(write.addr, $sformatf(
           "I/O write ordered (%s), version %0d", why, versions[write.addr].size() - 1));
    endfunction

    // Order a pending I/O write, and before it every older write of the same port to the same
    // line or of an older burst with the same ID. A port sends the operations of one line in
    // opening order, and a burst only after the Comps of the older bursts of its ID, but the lines
    // of one burst are in flight together.
    function void io_write_commit(int index, string why);
      io_write_t write = io_pending[index];
      for (int i = 0; i < index; i++) begin
        if (io_pending[i].node == write.node &&
            ((io_pending[i].id == write.id && io_pending[i].serial != write.serial) ||
             io_pending[i].addr == write.addr)) begin
          apply_io_write(io_pending[i], $sformatf(
                         "%s (line %h of burst %0d, %s)",
                         pick(io_pending[i].addr != write.addr,
                              "ahead of a younger write with its ID",
                              "ahead of a younger write of its port to the line"),
                         write.addr, write.serial, why));
          io_pending.delete(i);
          index--;
          i--;
        end
      end
      io_pending.delete(index);
      apply_io_write(write, why);
    endfunction

    function bit same_bytes(line_data_t a, line_data_t b, byte_mask_t mask);
      for (int i = 0; i < LINE_BYTES; i++) if (mask[i] && a[i*8+:8] != b[i*8+:8]) return 0;
      return 1;
    endfunction

    function byte_mask_t unpoisoned(poison_t poison);
      byte_mask_t mask = '1;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++)
      if (poison[beat]) mask[beat*BEAT_BYTES+:BEAT_BYTES] = '0;
      return mask;
    endfunction

    // Find the shortest run of pending writes to a line, each after the older writes of its port,
    // that turns the line into what the reader saw
    function bit io_search(line_data_t line, line_data_t data, byte_mask_t mask, int candidates[$],
                           int depth, ref int chosen[$]);
      if (same_bytes(line, data, mask)) return 1;
      if (depth == 0) return 0;
      foreach (candidates[k]) begin
        int index = candidates[k];
        bit ready = 1;
        bit used = 0;
        foreach (chosen[c]) if (chosen[c] == index) used = 1;
        if (used) continue;
        for (int j = 0; j < k; j++) begin
          int older = candidates[j];
          bit taken = 0;
          if (io_pending[older].node != io_pending[index].node) continue;
          foreach (chosen[c]) if (chosen[c] == older) taken = 1;
          if (!taken) ready = 0;
        end
        if (!ready) continue;
        chosen.push_back(index);
        if (io_search(
                merge_into(
                    line, io_pending[index].data, io_pending[index].mask
                ),
                data,
                mask,
                candidates,
                depth - 1,
                chosen
            ))
          return 1;
        void'(chosen.pop_back());
      end
      return 0;
    endfunction

    // A reader that sees pending I/O writes orders them, oldest of each port first
    function bit io_write_seen_masked(line_addr_t addr, line_data_t data, byte_mask_t mask);
      int candidates[$];
      int chosen[$];
      int order[$];
      if (same_bytes(value(addr), data, mask)) return 0;
      foreach (io_pending[i]) begin
        if (io_pending[i].addr == addr && candidates.size() < IO_SEARCH_DEPTH)
          candidates.push_back(i);
      end
      if (candidates.size() == 0) return 0;
      for (int depth = 1; depth <= candidates.size(); depth++) begin
        chosen.delete();
        if (io_search(value(addr), data, mask, candidates, depth, chosen)) break;
      end
      if (chosen.size() == 0) return 0;
      foreach (chosen[c]) order.push_back(io_pending[chosen[c]].number);
      foreach (order[c]) begin
        foreach (io_pending[i]) begin
          if (io_pending[i].number == order[c]) begin
            io_write_commit(i, "seen by a reader");
            break;
          end
        end
      end
      return 1;
    endfunction

    function bit io_write_seen(line_addr_t addr, line_data_t data, poison_t poison);
      return io_write_seen_masked(addr, data, unpoisoned(poison));
    endfunction

    // A Comp leaving the home orders the oldest pending write of its port to the line
    function void io_write_comp(int node, line_addr_t addr);
      foreach (io_pending[i]) begin
        if (io_pending[i].node == node && io_pending[i].addr == addr) begin
          io_write_commit(i, "Comp at the home");
          return;
        end
      end
    endfunction

    // The write response of a burst orders every line of it, in burst order
    function void io_burst_response(int node, logic [IO_ID_BITS-1:0] id, int serial);
      for (int i = 0; i < io_pending.size(); i++) begin
        if (io_pending[i].node == node && io_pending[i].id == id && io_pending[i].serial == serial)
        begin
          io_write_commit(i, "write response");
          i = -1;
        end
      end
    endfunction

    // Drop the lines of a write that must not take effect
    function void io_burst_drop(int node, logic [IO_ID_BITS-1:0] id, int serial);
      for (int i = io_pending.size() - 1; i >= 0; i--) begin
        if (io_pending[i].node == node && io_pending[i].id == id && io_pending[i].serial == serial)
        begin
          note(io_pending[i].addr, "I/O write answered with an error, not applied");
          io_pending.delete(i);
        end
      end
    endfunction

    // Number of values a line has taken, so a read can be checked against those since its start
    function int version_count(line_addr_t addr);
      return versions.exists(addr) ? versions[addr].size() : 1;
    endfunction

    // Bytes of one line read by the I/O port, which must come from a value no older than the read
    function void io_read_masked(int node, line_addr_t addr, line_data_t data, byte_mask_t mask,
                                 int first_version);
      note(addr, $sformatf("I/O read at node %0d returns, mask %h", node, mask));
      checked_io_reads++;
      for (int b = 0; b < LINE_BYTES; b++) checked_io_bytes += int'(mask[b]);
      if (io_write_seen_masked(addr, data, mask)) return;
      if (versions.exists(addr)) begin
        for (int i = versions[addr].size() - 1; i >= first_version - 1 && i >= 0; i--)
        if (same_bytes(versions[addr][i], data, mask)) return;
      end else if (same_bytes(value(addr), data, mask)) begin
        return;
      end
      fail(addr, $sformatf(
           "I/O read at node %0d returned %s, older than the read", node, version_name(addr, data)
           ));
    endfunction

    // Answer of one I/O read beat, SLVERR exactly when its half of the line is poisoned both at
    // the read's issue and now, with no I/O write of the line in flight
    function void io_read_answer(int node, line_addr_t addr, int beat, logic [1:0] resp,
                                 poison_t at_issue);
      bit now = poison_of(addr) [beat];
      if (io_pending_for(addr) != 0 || now != at_issue[beat]) return;
      if (now && resp == AXI_OKAY)
        fail(addr, $sformatf("I/O read at node %0d answered OKAY on poisoned beat %0d", node, beat
             ));
      else if (!now && resp == AXI_SLVERR)
        fail(addr, $sformatf("I/O read at node %0d answered SLVERR on clean beat %0d", node, beat));
    endfunction

    // Restart from memory after a reset of the complex
    function void reset();
      io_pending.delete();

      // Keep the poison that memory holds, which is all that is left after the reset
      poisoned.delete();
      for (int node = 0; node < MAX_NODES; node++)
      foreach (mem_poison[node][addr])
      if (mem_poison[node][addr] != '0) poisoned[addr] = mem_poison[node][addr];
      foreach (mem_read_error[addr]) poisoned[addr] = '1;
      latest.delete();
      versions.delete();
      memory_version.delete();
      holders.delete();
      history.delete();
    endfunction
  endclass

  sp_top_ref_model ref_model;

endpackage
