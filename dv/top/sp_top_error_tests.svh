// Error tests

// Probe every RAM model, so tests can flip and read stored bits
bind sp_ram_sp sp_top_ram_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_probe ();
bind sp_ram_1r1w sp_top_ram_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_probe ();

localparam int DATA_WORD_BITS = 72;
localparam int DATA_BEAT_BITS = 4 * DATA_WORD_BITS;
localparam int WAIT_SLOT_CYCLES = 20000;

// Sets that no random pool uses, so mid-traffic injections hit only their own lines
localparam int QUIET_SET_FIRST = 61;

typedef sp_top_fault_pkg::probe_word_t probe_word_t;

// A report of an uncorrectable tag names the line from the raw tag, so only its set is known. A
// corrected error that a unit counts behind an uncorrected one of the same cycle fills no log.
typedef struct {
  err_kind_e  kind;
  int         source;
  line_addr_t addr;
  bit         set_only;
  bit         no_log;
} err_expect_t;

err_expect_t reports_due[MAX_NODES][$];

// Set when the reports of one step may fill a log in either order
bit log_order_free;
int ram_ids[string];

// Categories in the order of IRQ_STATUS
typedef enum int {
  CAT_TAG,
  CAT_DIR,
  CAT_DATA,
  CAT_FILTER,
  CAT_MEM,
  CAT_PROTOCOL,
  CAT_IO,
  NUM_CATEGORIES
} category_e;

class sp_top_error_tests extends sp_top_snoop_tests;
  // ---------------------------------------------------------------------
  // RAM probes

  static function automatic bit name_has(string name, string part);
    if (part.len() > name.len()) return 0;
    for (int i = 0; i + part.len() <= name.len(); i++)
    if (name.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Probe of the RAM of one node whose instance path holds a part
  static function automatic int ram_of(int node, string part);
    string key = $sformatf("%0d %s", node, part);
    string prefix = $sformatf("nodes[%0d].", node);
    if (ram_ids.exists(key)) return ram_ids[key];
    foreach (sp_top_fault_pkg::probe_rams[i]) begin
      string name = sp_top_fault_pkg::probe_rams[i].name;
      if (name_has(name, prefix) && name_has(name, part)) begin
        ram_ids[key] = i;
        return i;
      end
    end
    tb_error($sformatf("no RAM of node %0d at %s", node, part));
    return -1;
  endfunction

  static function automatic int data_ram(int node, int bank, int group);
    return ram_of(node, $sformatf("g_bank[%0d].u_bank.u_data.gen_group[%0d].u_ram", bank, group));
  endfunction

  static function automatic int tag_ram(int node, int bank, int way);
    return ram_of(node, $sformatf("g_bank[%0d].u_bank.u_pipe.u_array.gen_way[%0d].u_tag", bank, way));
  endfunction

  static function automatic int dir_ram(int node, int bank, int group);
    return ram_of(node, $sformatf(
                  "g_bank[%0d].u_bank.u_pipe.u_array.gen_group[%0d].u_dir", bank, group));
  endfunction

  static function automatic int filter_ram(int node, int filter_bank);
    return ram_of(node, $sformatf("u_filter.gen_bank[%0d].u_ram", filter_bank));
  endfunction

  // Hand a request to the probe of one RAM and wait until it is served
  static task automatic post_probe(int ram);
    if (ram < 0) return;
    sp_top_fault_pkg::probe_pending = 1;
    sp_top_fault_pkg::probe_serial++;
    for (int i = 0; i < 4 && sp_top_fault_pkg::probe_pending; i++) tick();
    if (sp_top_fault_pkg::probe_pending) fatal($sformatf("RAM probe %0d did not answer", ram));
  endtask

  static task automatic ram_read(int ram, int row, output probe_word_t word);
    sp_top_fault_pkg::probe_op = sp_top_fault_pkg::PROBE_READ;
    sp_top_fault_pkg::probe_row = row;
    sp_top_fault_pkg::probe_target = ram;
    post_probe(ram);
    word = sp_top_fault_pkg::probe_result;
  endtask

  static task automatic ram_flip(int ram, int row, probe_word_t mask);
    sp_top_fault_pkg::probe_op = sp_top_fault_pkg::PROBE_FLIP;
    sp_top_fault_pkg::probe_row = row;
    sp_top_fault_pkg::probe_mask = mask;
    sp_top_fault_pkg::probe_target = ram;
    post_probe(ram);
  endtask

  // Lowest one or two bits that differ between two reads of one row
  static function automatic probe_word_t changed_bits(probe_word_t earlier_row,
                                                      probe_word_t later_row, int count);
    probe_word_t mask = '0;
    probe_word_t diff = earlier_row ^ later_row;
    int taken = 0;
    for (int i = 0; i < sp_top_fault_pkg::PROBE_BITS && taken < count; i++) begin
      if (diff[i]) begin
        mask[i] = 1'b1;
        taken++;
      end
    end
    if (taken < count) tb_error($sformatf("only %0d bits changed in the row", taken));
    return mask;
  endfunction

  // Check bits of a (72,64) word, with data columns the odd-weight bytes of weight three or more
  // in order of weight and then of value
  static function automatic logic [7:0] data_check_bits(logic [63:0] data);
    logic [7:0] check = '0;
    int column = 0;
    for (int ones = 3; ones <= 5; ones += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value) != ones || column == 64) continue;
        if (data[column]) check ^= 8'(value);
        column++;
      end
    end
    return check;
  endfunction

  // Way of a node's bank that holds a line, found by its data in the array
  static task automatic find_way(int node, line_addr_t line, output int way,
                                 output probe_word_t row_bits);
    int bank = bank_of(line, SIZE);
    int set = set_of(line, SIZE);
    line_data_t expected = ref_model.value(line);
    way = -1;
    for (int group = 0; group < WAY_GROUPS; group++) begin
      for (int index = 0; index < WAY_GROUP_WAYS; index++) begin
        probe_word_t word;
        bit same = 1;
        ram_read(data_ram(node, bank, group), set * WAY_GROUP_WAYS + index, word);
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          for (int w = 0; w < 4; w++) begin
            if (word[beat*DATA_BEAT_BITS+w*DATA_WORD_BITS+:WORD_BITS] !=
                expected[beat*BEAT_BITS+w*WORD_BITS+:WORD_BITS])
              same = 0;
          end
        end
        if (same) begin
          way = group * WAY_GROUP_WAYS + index;
          row_bits = word;
        end
      end
    end
    if (way < 0) tb_error($sformatf("node %0d: line %h not found in the data array", node, line));
  endtask

  static function automatic int data_row(line_addr_t line, int way);
    return set_of(line, SIZE) * WAY_GROUP_WAYS + way % WAY_GROUP_WAYS;
  endfunction

  // Flip bits of one word of a stored line
  static task automatic flip_data(int node, line_addr_t line, int way, int beat, int word,
                                  logic [DATA_WORD_BITS-1:0] bits);
    probe_word_t mask = '0;
    mask[beat*DATA_BEAT_BITS+word*DATA_WORD_BITS+:DATA_WORD_BITS] = bits;
    ram_flip(data_ram(node, bank_of(line, SIZE), way / WAY_GROUP_WAYS), data_row(line, way), mask);
  endtask

  // Check that each beat of a stored line carries the normal or the inverted check bits
  static function automatic void check_stored(int node, line_addr_t line, probe_word_t word,
                                              poison_t poison);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      for (int w = 0; w < 4; w++) begin
        int base = beat * DATA_BEAT_BITS + w * DATA_WORD_BITS;
        logic [7:0] check = data_check_bits(word[base+:WORD_BITS]);
        logic [7:0] stored = word[base+WORD_BITS+:8];
        if (poison[beat] ? (stored != ~check) : (stored != check))
          tb_error($sformatf(
                   "node %0d line %h beat %0d word %0d stored with check bits %h, expected %h",
                   node,
                   line,
                   beat,
                   w,
                   stored,
                   poison[beat] ? ~check : check
                   ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Error registers

  static function automatic category_e category_of(err_kind_e kind, int source);
    if (source == sp_node_regs_pkg::SP_NODE_SOURCE_IO) return CAT_IO;
    case (kind)
      ERR_TAG_CE, ERR_TAG_UE: return CAT_TAG;
      ERR_DIR_CE, ERR_DIR_UE: return CAT_DIR;
      ERR_DATA_CE, ERR_DATA_UE: return CAT_DATA;
      ERR_FILTER_CE, ERR_FILTER_UE: return CAT_FILTER;
      ERR_MEM_READ, ERR_MEM_WRITE: return CAT_MEM;
      default: return CAT_PROTOCOL;
    endcase
  endfunction

  static function automatic bit corrected_kind(err_kind_e kind);
    return kind inside {ERR_TAG_CE, ERR_DIR_CE, ERR_DATA_CE, ERR_FILTER_CE};
  endfunction

  static function automatic void expect_error(int node, err_kind_e kind, int source, line_addr_t addr,
                                              bit set_only = 0, bit no_log = 0);
    reports_due[node].push_back('{kind: kind, source: source, addr: addr, set_only: set_only,
                                no_log: no_log});
  endfunction

  static function automatic bit log_matches(err_expect_t due, logic [31:0] log_value, logic [31:0] low,
                                            logic [31:0] high);
    line_addr_t seen = {high[13:0], low[31:6]};
    line_addr_t mask = '1;
    if (due.set_only) mask = (line_addr_t'(1) << (cfg_bank_bits(SIZE) + cfg_set_bits(SIZE))) - 1;
    return log_value[7:4] == 4'(due.kind) && int'(log_value[11:8]) == due.source &&
        ((seen ^ due.addr) & mask) == '0;
  endfunction

  static function automatic int bank_source(line_addr_t line);
    return bank_of(line, SIZE);
  endfunction

  static task automatic enable_interrupts();
    irq_expected = 1;
    for (int n = 0; n < NODES; n++) apb_write(n, sp_node_regs_pkg::SP_NODE_IRQ_ENABLE_OFFSET, '1);
  endtask

  // Read one log and match it against the reports of its class, the first of them expected
  static task automatic check_log(int node, bit uncorrected, err_expect_t due[$], string step);
    int log_offset = uncorrected ? sp_node_regs_pkg::SP_NODE_UE_LOG_OFFSET :
        sp_node_regs_pkg::SP_NODE_CE_LOG_OFFSET;
    string name = uncorrected ? "UE_LOG" : "CE_LOG";
    logic [31:0] log_value;
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    err_expect_t fills[$];
    foreach (due[i]) if (!due[i].no_log) fills.push_back(due[i]);
    apb_transfer(node, 1'b0, log_offset, '0, log_value, error);
    if (fills.size() == 0) begin
      if (log_value[1:0] != 2'b00)
        tb_error($sformatf("%s: node %0d %s is %h with no error expected", step, node, name,
                           log_value));
      return;
    end
    apb_transfer(node, 1'b0, log_offset + 4, '0, low, error);
    apb_transfer(node, 1'b0, log_offset + 8, '0, high, error);
    if (!log_value[0]) begin
      tb_error($sformatf("%s: node %0d %s not valid, %0d error(s) expected, the first %s at %h",
                         step, node, name, due.size(), due[0].kind.name(), due[0].addr));
      return;
    end
    if (log_value[1] != (due.size() > 1))
      tb_error($sformatf("%s: node %0d %s overflow %0d with %0d error(s) expected", step, node,
                         name, log_value[1], due.size()));
    if (log_order_free) begin
      foreach (fills[i]) if (log_matches(fills[i], log_value, low, high)) return;
    end
    if (!log_matches(fills[0], log_value, low, high))
      tb_error($sformatf(
               "%s: node %0d %s holds kind %0d source %0d line %h, expected %s source %0d line %h",
               step,
               node,
               name,
               log_value[7:4],
               log_value[11:8],
               {high[13:0], low[31:6]},
               fills[0].kind.name(),
               fills[0].source,
               fills[0].addr
               ));
  endtask

  // Compare every node's counters, logs and interrupt with the reports due, then clear them
  static task automatic check_errors(string step);
    tick(4);
    for (int n = 0; n < NODES; n++) begin
      int corrected[NUM_CATEGORIES];
      int uncorrected[NUM_CATEGORIES];
      logic [31:0] status_due = '0;
      err_expect_t ce_due[$];
      err_expect_t ue_due[$];
      logic [31:0] value;
      bit error;
      foreach (corrected[c]) begin
        corrected[c]   = 0;
        uncorrected[c] = 0;
      end
      foreach (reports_due[n][i]) begin
        category_e category = category_of(reports_due[n][i].kind, reports_due[n][i].source);
        if (corrected_kind(reports_due[n][i].kind)) begin
          corrected[category]++;
          ce_due.push_back(reports_due[n][i]);
        end else begin
          uncorrected[category]++;
          ue_due.push_back(reports_due[n][i]);
          status_due[category] = 1'b1;
        end
      end

      // Counters of every category
      for (int c = 0; c < NUM_CATEGORIES; c++) begin
        int offset = sp_node_regs_pkg::SP_NODE_ERR_COUNT_TAG_OFFSET + 4 * c;
        logic [31:0] expected = {16'(uncorrected[c]), 16'(corrected[c])};
        apb_transfer(n, 1'b0, offset, '0, value, error);
        if (error || value != expected)
          tb_error($sformatf("%s: node %0d counter of category %s reads %h, expected %h", step, n,
                             category_e'(c), value, expected));
      end

      // Logs, status and interrupt
      check_log(n, 1'b1, ue_due, step);
      check_log(n, 1'b0, ce_due, step);
      apb_transfer(n, 1'b0, sp_node_regs_pkg::SP_NODE_IRQ_STATUS_OFFSET, '0, value, error);
      if (value != status_due)
        tb_error($sformatf("%s: node %0d IRQ_STATUS %h, expected %h", step, n, value, status_due));
      if (node_irq[n] !== (status_due != '0))
        tb_error($sformatf("%s: node %0d irq %b with IRQ_STATUS %h", step, n, node_irq[n],
                           status_due));

      // Clear for the next step
      for (int c = 0; c < NUM_CATEGORIES; c++)
      apb_write(n, sp_node_regs_pkg::SP_NODE_ERR_COUNT_TAG_OFFSET + 4 * c, '0);
      apb_write(n, sp_node_regs_pkg::SP_NODE_UE_LOG_OFFSET, 32'h3);
      apb_write(n, sp_node_regs_pkg::SP_NODE_CE_LOG_OFFSET, 32'h3);
      apb_write(n, sp_node_regs_pkg::SP_NODE_IRQ_STATUS_OFFSET, '1);
      reports_due[n].delete();
    end
    log_order_free = 0;
    tick(2);
    for (int n = 0; n < NODES; n++)
    if (node_irq[n] !== 1'b0) tb_error($sformatf("%s: node %0d irq still high after clearing", step, n));
    $display("[%0d] %s: error counters, logs and interrupts checked", cycle, step);
  endtask

  // ---------------------------------------------------------------------
  // Stimulus helpers

  static function automatic bit ring_on();
    return RING_EN && NODES == MAX_NODES;
  endfunction

  // Wait until one core has nothing queued or open, while others may run random traffic
  static task automatic wait_slot(int node, int core);
    int slot = slot_of(node, core);
    for (int i = 0; i < WAIT_SLOT_CYCLES; i++) begin
      if (cmd_q[slot].size() == 0 && outstanding[slot] == 0) return;
      tick();
    end
    fatal($sformatf("%s still busy %0d cycles later", slot_name(slot), WAIT_SLOT_CYCLES));
  endtask

  // Data message for a line sent to a node, with its poison and error flags
  static function automatic void check_ring_data(line_addr_t line, int from, int to, poison_t poison,
                                                 logic error, longint unsigned since, msg_type_e kind);
    int index;
    if (!ring_on() || from == to) return;
    index = find_event(line, kind, from, 0, since);
    if (index < 0) begin
      tb_error($sformatf("no %s for line %h left node %0d", kind.name(), line, from));
      return;
    end
    if (int'(ring_log[index].header.dst_node) != to || ring_log[index].header.poison != poison ||
        ring_log[index].header.error != error)
      tb_error($sformatf("%s for line %h from node %0d to %0d with poison %b error %0d, expected to %0d with poison %b error %0d",
                         kind.name(), line, from, ring_log[index].header.dst_node,
                         ring_log[index].header.poison, ring_log[index].header.error, to, poison,
                         error));
  endfunction

  static function automatic void expect_fill_poison(int node, int core, poison_t poison, logic error,
                                                    string what);
    int slot = slot_of(node, core);
    if (last_fill_poison[slot] != poison || last_fill_error[slot] !== error)
      tb_error($sformatf("%s: %s filled with poison %b error %0d, expected poison %b error %0d",
                         what, slot_name(slot), last_fill_poison[slot], last_fill_error[slot],
                         poison, error));
  endfunction

  // I/O read of a whole line, with the answer of each beat
  static function automatic void io_read_expect(int node, int id, line_addr_t line,
                                                poison_t poison);
    io_burst_t burst = io_burst(IO_READ, id, byte_addr(line), 2, 5, AXI_INCR);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++)
    burst.beat_resp.push_back(poison[beat] ? AXI_SLVERR : AXI_OKAY);
    io_send(node, burst);
  endfunction

  static function automatic bit mem_written(int node, line_addr_t line);
    foreach (mem_write_log[node][i]) if (mem_write_log[node][i] == line) return 1;
    return 0;
  endfunction

  static function automatic void error_setup();
    if ($test$plusargs("list_rams"))
      foreach (sp_top_fault_pkg::probe_rams[i])
      $display("RAM %0d: %s, %0d x %0d", i, sp_top_fault_pkg::probe_rams[i].name,
               sp_top_fault_pkg::probe_rams[i].depth, sp_top_fault_pkg::probe_rams[i].width);
    ring_log.delete();
    ring_log_on = 1;
    for (int n = 0; n < MAX_NODES; n++) reports_due[n].delete();
  endfunction

  // Take a line unique, store to it and write it back, so the node holds it dirty in its array
  static task automatic make_dirty(int node, int core, line_addr_t line);
    issue(node, core, CMD_RD_UNIQUE, line);
    issue(node, core, CMD_STORE, line);
    issue(node, core, CMD_WB_DIRTY, line);
    wait_idle();
  endtask

  // Fill the set of a line at a node with other lines of its home, so the line is evicted
  static task automatic evict_by_set(int node, int core, line_addr_t line, int tag_base);
    for (int k = 0; k < WAYS + 8; k++) begin
      line_addr_t other = line ^ (line_addr_t'(tag_base) + line_addr_t'(k)) << (cfg_bank_bits(
          SIZE) + cfg_set_bits(SIZE));
      issue(node, core, CMD_RD_SHARED, other);
      issue(node, core, CMD_EVICT_CLEAN, other);
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------
  // Poison from memory, end to end (design review R7)

  static task automatic test_error_poison();
    int home = NODES - 1;
    int reader = 0;
    int other = ring_on() ? 1 : 0;
    line_addr_t poisoned = make_line(home, 0, QUIET_SET_FIRST, 3400);
    line_addr_t failing = make_line(home, banks - 1, QUIET_SET_FIRST, 3400);
    longint unsigned start;
    probe_word_t row_bits;
    int way;
    start_complex();
    error_setup();
    enable_interrupts();
    mem_poison[home][poisoned] = 2'b10;
    mem_read_error[failing] = 1;

    // Poisoned beat from memory to a core, over the ring
    start = cycle;
    issue(reader, 0, CMD_RD_SHARED, poisoned);
    wait_idle();
    expect_fill_poison(reader, 0, 2'b10, 1'b0, "poisoned memory line");
    check_ring_data(poisoned, home, reader, 2'b10, 1'b0, start, MSG_DATA);
    check_errors("poisoned memory line read");

    // Stored with inverted check bits on the poisoned beat alone
    find_way(reader, poisoned, way, row_bits);
    if (way >= 0) check_stored(reader, poisoned, row_bits, 2'b10);
    $display("[%0d] node %0d stores line %h in way %0d with the poisoned beat marked", cycle, reader,
             poisoned, way);

    // A hit by another core of the node is poisoned too, and reports nothing
    clear_stats();
    issue(reader, 1, CMD_RD_SHARED, poisoned);
    wait_idle();
    expect_fill_poison(reader, 1, 2'b10, 1'b0, "hit on a stored poisoned line");
    if (memory_reads() != 0) tb_error("the hit on the stored poisoned line read memory");
    check_errors("stored poisoned line hit");

    // Another node reads it from memory, and the I/O port answers SLVERR on that beat
    if (other != reader) begin
      start = cycle;
      issue(other, 2, CMD_RD_SHARED, poisoned);
      wait_idle();
      expect_fill_poison(other, 2, 2'b10, 1'b0, "poisoned line at another node");
      check_ring_data(poisoned, home, other, 2'b10, 1'b0, start, MSG_DATA);
    end
    io_read_expect(other, 1, poisoned, 2'b10);
    wait_idle();
    expect_error(other, ERR_IO_SLVERR, sp_node_regs_pkg::SP_NODE_SOURCE_IO, poisoned);
    check_errors("poisoned line read by the I/O port");

    // A memory read error poisons both beats, sets the error flag and is logged at the home
    start = cycle;
    expected_errors[slot_of(reader, 3)] = 1;
    issue(reader, 3, CMD_RD_SHARED, failing);
    wait_idle();
    expect_fill_poison(reader, 3, 2'b11, 1'b1, "memory read error");
    if (expected_errors[slot_of(reader, 3)] != 0) tb_error("memory read error did not reach the core");
    check_ring_data(failing, home, reader, 2'b11, 1'b1, start, MSG_DATA);
    expect_error(home, ERR_MEM_READ, sp_node_regs_pkg::SP_NODE_SOURCE_MEMORY, failing);
    check_errors("memory read error");
    find_way(reader, failing, way, row_bits);
    if (way >= 0) check_stored(reader, failing, row_bits, 2'b11);

    // The failed line stays poisoned for the next reader of the node
    clear_stats();
    issue(reader, 4, CMD_RD_SHARED, failing);
    wait_idle();
    expect_fill_poison(reader, 4, 2'b11, 1'b0, "hit on a line that failed its memory read");
    check_errors("hit on a line that failed its memory read");
    $display("[%0d] poison from memory reached the ring, the array, %0d core(s) and the I/O port",
             cycle, other != reader ? 4 : 3);
  endtask

  // ---------------------------------------------------------------------
  // Double-bit data error in a dirty line, delivered poisoned and written back poisoned

  static task automatic test_error_data_ue();
    int node = 0;
    int home = NODES - 1;
    int other = ring_on() ? 2 : 0;
    line_addr_t evicted = make_line(home, 0, QUIET_SET_FIRST + 1, 3500);
    line_addr_t snooped = make_line(home, banks - 1, QUIET_SET_FIRST + 1, 3500);
    longint unsigned start;
    probe_word_t row_bits;
    int way;
    start_complex();
    error_setup();
    enable_interrupts();

    // Dirty line in the array, two bits flipped in beat 0
    make_dirty(node, 0, evicted);
    find_way(node, evicted, way, row_bits);
    check_stored(node, evicted, row_bits, 2'b00);
    flip_data(node, evicted, way, 0, 1, 72'h3);

    // A hit delivers beat 0 poisoned and logs the error
    issue(node, 1, CMD_RD_SHARED, evicted);
    wait_idle();
    expect_fill_poison(node, 1, 2'b01, 1'b0, "double-bit error on a hit");
    expect_error(node, ERR_DATA_UE, bank_source(evicted), evicted);
    check_errors("double-bit data error on a hit");
    issue(node, 1, CMD_EVICT_CLEAN, evicted);
    wait_idle();

    // Eviction writes it back with the poison, and memory returns it on RUSER
    start = cycle;
    mem_write_log[home].delete();
    evict_by_set(node, 2, evicted, 1);
    if (!mem_written(home, evicted)) tb_error($sformatf("line %h not written back", evicted));
    if (!mem_poison[home].exists(evicted) || mem_poison[home][evicted] != 2'b01)
      tb_error($sformatf("line %h written back with poison %b, expected 01", evicted,
                         mem_poison[home].exists(evicted) ? mem_poison[home][evicted] : 2'b00));
    check_ring_data(evicted, node, home, 2'b01, 1'b0, start, MSG_WB);
    expect_error(node, ERR_DATA_UE, bank_source(evicted), evicted);
    check_errors("eviction of a line with a double-bit error");

    start = cycle;
    issue(other, 3, CMD_RD_SHARED, evicted);
    wait_idle();
    expect_fill_poison(other, 3, 2'b01, 1'b0, "line read back after a poisoned writeback");
    io_read_expect(other, 2, evicted, 2'b01);
    wait_idle();
    expect_error(other, ERR_IO_SLVERR, sp_node_regs_pkg::SP_NODE_SOURCE_IO, evicted);
    check_errors("poisoned writeback read back");

    // Snoop data from a poisoned dirty line goes to memory with its poison
    if (ring_on()) begin
      make_dirty(node, 4, snooped);
      find_way(node, snooped, way, row_bits);
      flip_data(node, snooped, way, 1, 2, 72'h30);
      start = cycle;
      mem_write_log[home].delete();
      issue(other, 5, CMD_RD_SHARED, snooped);
      wait_idle();
      expect_fill_poison(other, 5, 2'b10, 1'b0, "snoop data from a poisoned dirty line");
      check_ring_data(snooped, node, home, 2'b10, 1'b0, start, MSG_SNP_RSP);
      if (!mem_written(home, snooped) || mem_poison[home][snooped] != 2'b10)
        tb_error($sformatf("line %h snoop data not written to memory with poison 10", snooped));
      expect_error(node, ERR_DATA_UE, bank_source(snooped), snooped);
      check_errors("snoop of a line with a double-bit error");
    end
  endtask

  // ---------------------------------------------------------------------
  // Double-bit directory error (design review R6 and R20)

  // Directory row of a line's group, read before a step that changes only that line's word
  static task automatic dir_change(int node, line_addr_t line, int way,
                                   output probe_word_t earlier_row);
    ram_read(dir_ram(node, bank_of(line, SIZE), way / WAY_GROUP_WAYS), set_of(line, SIZE), earlier_row);
  endtask

  static task automatic flip_dir(int node, line_addr_t line, int way, probe_word_t earlier_row,
                                 int count);
    int ram = dir_ram(node, bank_of(line, SIZE), way / WAY_GROUP_WAYS);
    probe_word_t later_row;
    ram_read(ram, set_of(line, SIZE), later_row);
    ram_flip(ram, set_of(line, SIZE), changed_bits(earlier_row, later_row, count));
  endtask

  static task automatic test_error_dir_ue();
    int node = 0;
    int home = ring_on() ? 1 : 0;
    int sharer = ring_on() ? 3 : 0;
    line_addr_t shared_line = make_line(home, 0, QUIET_SET_FIRST + 2, 3600);
    line_addr_t owned_line = make_line(home, banks - 1, QUIET_SET_FIRST + 2, 3600);
    longint unsigned start;
    probe_word_t row_bits;
    probe_word_t earlier_row;
    int way;
    int wb_index;
    int request_index;
    start_complex();
    error_setup();
    enable_interrupts();

    // Shared by two cores of the node and by another die
    issue(node, 0, CMD_RD_SHARED, shared_line);
    wait_idle();
    if (sharer != node) begin
      issue(sharer, 1, CMD_RD_SHARED, shared_line);
      wait_idle();
    end
    find_way(node, shared_line, way, row_bits);
    dir_change(node, shared_line, way, earlier_row);
    issue(node, 2, CMD_RD_SHARED, shared_line);
    wait_idle();
    flip_dir(node, shared_line, way, earlier_row, 2);

    // The next request writes the line back and invalidates it before it is served
    start = cycle;
    mem_write_log[home].delete();
    issue(node, 3, CMD_RD_UNIQUE, shared_line);
    issue(node, 3, CMD_STORE, shared_line);
    wait_idle();
    if (ref_model.state_of(shared_line, slot_of(node, 0)) != STATE_I ||
        ref_model.state_of(shared_line, slot_of(node, 2)) != STATE_I)
      tb_error("the cores of the node still hold the line after its directory error");
    if (ring_on()) begin
      wb_index = find_event(shared_line, MSG_WB, node, 0, start);
      request_index = find_event(shared_line, MSG_RD_UNIQUE, node, 0, start);
      if (wb_index < 0) tb_error($sformatf("no WB of line %h after its directory error", shared_line));
      else if (request_index >= 0 && ring_log[request_index].cycle < ring_log[wb_index].cycle)
        tb_error("the request left the node ahead of the WB of its directory error");
      if (mem_written(home, shared_line))
        tb_error("the home wrote the WB of a node that is not the owner");
      issue(sharer, 1, CMD_READ, shared_line);
      wait_idle();
    end
    expect_error(node, ERR_DIR_UE, bank_source(shared_line), shared_line);
    check_errors("directory error on a shared line");

    // A dirty line whose only copy is in the array must reach memory
    make_dirty(node, 4, owned_line);
    find_way(node, owned_line, way, row_bits);
    dir_change(node, owned_line, way, earlier_row);
    issue(node, 5, CMD_RD_SHARED, owned_line);
    wait_idle();
    flip_dir(node, owned_line, way, earlier_row, 2);
    mem_write_log[home].delete();
    issue(node, 6, CMD_RD_UNIQUE, owned_line);
    issue(node, 6, CMD_LOAD, owned_line);
    issue(node, 6, CMD_STORE, owned_line);
    wait_idle();
    if (!mem_written(home, owned_line))
      tb_error($sformatf("dirty line %h not written back after its directory error", owned_line));
    issue(sharer, 7, CMD_READ, owned_line);
    wait_idle();
    expect_error(node, ERR_DIR_UE, bank_source(owned_line), owned_line);
    check_errors("directory error on a dirty line");
  endtask

  // ---------------------------------------------------------------------
  // Directory double-bit error on a line that the node shares with another die (protocol
  // counterexample C4)

  // Take a line E at one node, share it with a sharer through a SnpShared, then break its
  // directory word at the node with the bits that the snoop changed
  static task automatic share_then_break(int node, int sharer, line_addr_t line);
    probe_word_t row_bits;
    probe_word_t earlier_row;
    int way;
    issue(node, 0, CMD_RD_SHARED, line);
    wait_idle();
    find_way(node, line, way, row_bits);
    dir_change(node, line, way, earlier_row);
    issue(sharer, 1, CMD_RD_SHARED, line);
    wait_idle();
    if (ref_model.state_of(line, slot_of(node, 0)) != STATE_S ||
        ref_model.state_of(line, slot_of(sharer, 1)) != STATE_S)
      tb_error($sformatf("line %h is not shared by node %0d and node %0d after the SnpShared", line,
                         node, sharer));
    flip_dir(node, line, way, earlier_row, 2);
    $display("[%0d] line %h shared by nodes %0d and %0d, directory word of node %0d broken", cycle,
             line, node, sharer, node);
  endtask

  // After a request of the node, its WB left ahead of the request and was not written, and the
  // sharer was invalidated before the node's grant. After a SnpInv, the node answered. Either way
  // no other core of the node holds the line.
  static function automatic void check_collected(int node, int home, int sharer, line_addr_t line,
                                                 longint unsigned start, bit own_request);
    if (own_request) begin
      int wb_index = find_event(line, MSG_WB, node, 0, start);
      int invalidate = find_event(line, MSG_SNP_INV, sharer, 1, start);
      int request = find_event(line, MSG_RD_UNIQUE, node, 0, start);
      int grant = find_event(line, MSG_DATA, node, 1, start);
      if (request < 0) request = find_event(line, MSG_UPGRADE, node, 0, start);
      if (grant < 0) grant = find_event(line, MSG_GRANT_E, node, 1, start);
      if (wb_index < 0) tb_error($sformatf("no WB of line %h after its directory error", line));
      else if (request >= 0 && ring_log[request].cycle < ring_log[wb_index].cycle)
        tb_error($sformatf("the request for line %h left ahead of the WB of its directory error",
                           line));
      if (mem_written(home, line))
        tb_error($sformatf("home %0d wrote the WB of line %h from node %0d, which is not the owner",
                           home, line, node));
      if (invalidate < 0)
        tb_error($sformatf("node %0d was never invalidated for line %h", sharer, line));
      else if (grant >= 0 && ring_log[grant].cycle < ring_log[invalidate].cycle)
        tb_error($sformatf("node %0d was granted line %h before node %0d was invalidated", node,
                           line, sharer));
    end else if (find_event(line, MSG_SNP_RSP, node, 0, start) < 0) begin
      tb_error($sformatf("node %0d never answered the SnpInv for line %h", node, line));
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (own_request && core == 0) continue;
      if (ref_model.state_of(line, slot_of(node, core)) != STATE_I)
        tb_error($sformatf("%s still holds line %h after its directory error",
                           slot_name(slot_of(node, core)), line));
    end
  endfunction

  static task automatic test_dir_error_shared();
    int node = 0;
    int home = 1;
    int sharer = 3;
    line_addr_t written = make_line(home, 0, QUIET_SET_FIRST - 1, 3700);
    line_addr_t snooped = make_line(home, banks - 1, QUIET_SET_FIRST - 1, 3700);
    longint unsigned start;
    if (!ring_on()) fatal("needs the four-node ring");
    start_complex();
    snoop_setup();
    error_setup();
    enable_interrupts();
    snoop_keeps_shared[slot_of(node, 0)] = 1;

    // Upgrade from the sharing core, which the node must not grant itself
    share_then_break(node, sharer, written);
    start = cycle;
    mem_write_log[home].delete();
    issue(node, 0, CMD_UPGRADE, written);
    issue(node, 0, CMD_STORE, written);
    wait_idle();
    check_collected(node, home, sharer, written, start, 1);
    issue(sharer, 1, CMD_READ, written);
    wait_idle();
    expect_error(node, ERR_DIR_UE, bank_source(written), written);
    check_errors("directory error on a line shared with another die, then an Upgrade");

    // Write from the other die instead, so the node meets the error in a SnpInv
    share_then_break(node, sharer, snooped);
    start = cycle;
    mem_write_log[home].delete();
    issue(sharer, 2, CMD_RD_UNIQUE, snooped);
    issue(sharer, 2, CMD_STORE, snooped);
    wait_idle();
    check_collected(node, home, sharer, snooped, start, 0);
    issue(node, 5, CMD_READ, snooped);
    wait_idle();
    expect_error(node, ERR_DIR_UE, bank_source(snooped), snooped);
    check_errors("directory error on a line shared with another die, then a SnpInv");
    for (int slot = 0; slot < slots(); slot++)
    if (commands_skipped[slot] != 0)
      tb_error($sformatf("%s skipped %0d directed commands", slot_name(slot), commands_skipped[slot]));
  endtask

  // ---------------------------------------------------------------------
  // Double-bit filter error at the home (design review R6)

  static task automatic flip_filter(int home, line_addr_t line, probe_word_t earlier_row,
                                    int count);
    int filter_set = filter_set_of(line, SIZE);
    int ram = filter_ram(home, filter_set % FILTER_BANKS);
    probe_word_t later_row;
    ram_read(ram, filter_set / FILTER_BANKS, later_row);
    ram_flip(ram, filter_set / FILTER_BANKS, changed_bits(earlier_row, later_row, count));
  endtask

  static task automatic filter_row(int home, line_addr_t line, output probe_word_t word);
    int filter_set = filter_set_of(line, SIZE);
    ram_read(filter_ram(home, filter_set % FILTER_BANKS), filter_set / FILTER_BANKS, word);
  endtask

  static task automatic test_error_filter_ue();
    int home = 2;
    int owner = 0;
    int requester = 1;
    line_addr_t line = make_line(home, 0, QUIET_SET_FIRST + 3, 3700);
    longint unsigned start;
    probe_word_t earlier_row;
    start_complex();
    if (!ring_on()) fatal("needs the four-node ring");
    error_setup();
    enable_interrupts();

    // Owned dirty in a core of another node, then the home's entry is hit by two flipped bits
    filter_row(home, line, earlier_row);
    issue(owner, 0, CMD_RD_UNIQUE, line);
    issue(owner, 0, CMD_STORE, line);
    wait_idle();
    flip_filter(home, line, earlier_row, 2);

    // Every node but the requester is snooped as an owner, and the dirty data is returned
    start = cycle;
    issue(requester, 1, CMD_RD_SHARED, line);
    issue(requester, 1, CMD_LOAD, line);
    wait_idle();
    for (int n = 0; n < NODES; n++) begin
      if (n == requester || n == home) continue;
      if (count_events(line, MSG_SNP_SHARED, n, 1, start) +
          count_events(line, MSG_SNP_INV, n, 1, start) == 0)
        tb_error($sformatf("no snoop reached node %0d after the filter error", n));
    end
    expect_error(home, ERR_FILTER_UE, sp_node_regs_pkg::SP_NODE_SOURCE_HOME, line);
    check_errors("filter double-bit error");

    // The line is served normally afterwards
    issue(3, 2, CMD_RD_UNIQUE, line);
    issue(3, 2, CMD_STORE, line);
    wait_idle();
    issue(owner, 3, CMD_READ, line);
    wait_idle();
    check_errors("line served after the filter error");
  endtask

  // ---------------------------------------------------------------------
  // Double-bit tag error with dirty lines and core copies in other sets of the way

  static task automatic test_error_tag_ue();
    int node = 0;
    int home = ring_on() ? 1 : 0;
    int reader = ring_on() ? 2 : 0;
    line_addr_t failed = make_line(home, 0, QUIET_SET_FIRST, 3800);
    line_addr_t same_way[$];
    int holder[$];
    probe_word_t row_bits;
    int way;
    int target_way;
    start_complex();
    error_setup();
    enable_interrupts();

    // One line in each of several fresh sets, keeping those that share the failed line's way. No
    // core keeps the failed line, because its core copies are lost with its tag.
    issue(node, 0, CMD_RD_SHARED, failed);
    issue(node, 0, CMD_EVICT_CLEAN, failed);
    wait_idle();
    find_way(node, failed, target_way, row_bits);
    for (int k = 1; k < 12; k++) begin
      line_addr_t line = make_line(home, 0, QUIET_SET_FIRST - 4 * k, 3800 + k);
      issue(node, k % NUM_CORES, CMD_RD_UNIQUE, line);
      wait_idle();
      find_way(node, line, way, row_bits);
      if (way == target_way) begin
        same_way.push_back(line);
        holder.push_back(k % NUM_CORES);
      end
    end
    if (same_way.size() < 4)
      fatal($sformatf("only %0d lines landed in way %0d", same_way.size(), target_way));

    // Half of them dirty in the array alone, half held by their cores
    foreach (same_way[i]) begin
      issue(node, holder[i], CMD_STORE, same_way[i]);
      if (i % 2 == 0) issue(node, holder[i], CMD_WB_DIRTY, same_way[i]);
    end
    wait_idle();
    $display("[%0d] %0d lines of other sets in way %0d, dirty in the array or in a core", cycle,
             same_way.size(), target_way);

    // Two flipped tag bits, found by the next lookup of the set
    ram_flip(tag_ram(node, bank_of(failed, SIZE), target_way), set_of(failed, SIZE), 'h3);
    issue(node, 7, CMD_READ, failed);
    wait_idle();
    expect_error(node, ERR_TAG_UE, bank_source(failed), failed, 1);
    check_errors("tag double-bit error");

    // Every other line of the way keeps its data, read by another node and by its own
    foreach (same_way[i]) issue(reader, (holder[i] + 4) % NUM_CORES, CMD_READ, same_way[i]);
    wait_idle();
    foreach (same_way[i]) issue(node, holder[i], CMD_READ, same_way[i]);
    wait_idle();
    check_errors("lines of the failed way read back");
  endtask

  // ---------------------------------------------------------------------
  // Single-bit errors in tags, directory, filter and data, in mid-traffic

  static task automatic test_error_corrected();
    int node = 0;
    int home = ring_on() ? 3 : 0;
    line_addr_t data_line = make_line(home, 0, QUIET_SET_FIRST, 3900);
    line_addr_t tag_line = make_line(home, banks - 1, QUIET_SET_FIRST, 3900);
    line_addr_t dir_line = make_line(home, 0, QUIET_SET_FIRST + 1, 3900);
    line_addr_t filter_line = make_line(home, banks - 1, QUIET_SET_FIRST + 1, 3900);
    probe_word_t row_bits;
    probe_word_t earlier_row;
    probe_word_t filter_before;
    int data_way;
    int tag_way;
    int dir_way;
    start_complex();
    error_setup();
    enable_interrupts();

    // Lines in place before the traffic starts
    issue(node, 0, CMD_RD_SHARED, data_line);
    issue(node, 0, CMD_EVICT_CLEAN, data_line);
    make_dirty(node, 1, tag_line);
    issue(node, 2, CMD_RD_SHARED, dir_line);
    wait_idle();
    find_way(node, data_line, data_way, row_bits);
    find_way(node, tag_line, tag_way, row_bits);
    find_way(node, dir_line, dir_way, row_bits);
    dir_change(node, dir_line, dir_way, earlier_row);
    issue(node, 3, CMD_RD_SHARED, dir_line);
    wait_idle();
    if (ring_on()) begin
      filter_row(home, filter_line, filter_before);
      issue(1, 0, CMD_RD_SHARED, filter_line);
      wait_idle();
    end
    check_errors("set-up");

    // Random traffic on four cores of every node
    make_private_pools(24, 4000);
    for (int n = 0; n < NODES; n++) for (int core = 4; core < NUM_CORES; core++) random_mix(slot_of(
        n, core), 30);
    bp_phase = PHASE_RANDOM;
    tick(500);

    // Data: one flipped bit, corrected on the hit
    flip_data(node, data_line, data_way, 1, 3, 72'h1 << 17);
    issue(node, 1, CMD_READ, data_line);
    wait_slot(node, 1);
    expect_error(node, ERR_DATA_CE, bank_source(data_line), data_line);
    check_errors("data single-bit error");

    // Tag: one flipped bit, corrected and the lookup replayed
    ram_flip(tag_ram(node, bank_of(tag_line, SIZE), tag_way), set_of(tag_line, SIZE), 'h4);
    issue(node, 2, CMD_READ, tag_line);
    wait_slot(node, 2);
    expect_error(node, ERR_TAG_CE, bank_source(tag_line), tag_line);
    check_errors("tag single-bit error");

    // Directory: one flipped bit of the line's word
    flip_dir(node, dir_line, dir_way, earlier_row, 1);
    issue(node, 1, CMD_RD_SHARED, dir_line);
    wait_slot(node, 1);
    expect_error(node, ERR_DIR_CE, bank_source(dir_line), dir_line);
    check_errors("directory single-bit error");

    // Filter: one flipped bit of the line's entry, seen by the next request at the home
    if (ring_on()) begin
      flip_filter(home, filter_line, filter_before, 1);
      issue(2, 1, CMD_RD_UNIQUE, filter_line);
      issue(2, 1, CMD_STORE, filter_line);
      wait_slot(2, 1);
      issue(1, 2, CMD_READ, filter_line);
      wait_slot(1, 2);
      expect_error(home, ERR_FILTER_CE, sp_node_regs_pkg::SP_NODE_SOURCE_HOME, filter_line);
      check_errors("filter single-bit error");
    end

    // Every line read again once the traffic stops
    stop_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    issue(node, 5, CMD_READ, data_line);
    issue(node, 6, CMD_READ, tag_line);
    issue(node, 7, CMD_READ, dir_line);
    if (ring_on()) issue(3, 0, CMD_READ, filter_line);
    wait_idle();
    expect_error(node, ERR_DATA_CE, bank_source(data_line), data_line);
    report_random();
    check_errors("lines read again");
  endtask

  // ---------------------------------------------------------------------
  // Memory write errors, the second while the log is held

  static task automatic test_error_mem_write();
    int home = NODES - 1;
    int writer = 0;
    line_addr_t first = make_line(home, 0, QUIET_SET_FIRST + 2, 4100);
    line_addr_t second = make_line(home, banks - 1, QUIET_SET_FIRST + 2, 4100);
    start_complex();
    error_setup();
    enable_interrupts();
    mem_write_error[first] = 1;
    mem_write_error[second] = 1;

    // A whole-line I/O write and a dirty eviction, both answered SLVERR by memory
    io_write_line(writer, 1, first, '1);
    wait_idle();
    make_dirty(writer, 0, second);
    evict_by_set(writer, 1, second, 1);
    if (!mem_written(home, first) || !mem_written(home, second))
      tb_error("a line was not written to memory");
    expect_error(home, ERR_MEM_WRITE, sp_node_regs_pkg::SP_NODE_SOURCE_MEMORY, first);
    expect_error(home, ERR_MEM_WRITE, sp_node_regs_pkg::SP_NODE_SOURCE_MEMORY, second);
    check_errors("memory write errors");
  endtask

  // ---------------------------------------------------------------------
  // Two reports of one unit in one cycle, and an uncorrected error while the log is held

  static task automatic test_error_same_cycle();
    int node = 0;
    int home = ring_on() ? 2 : 0;
    line_addr_t both = make_line(home, 0, QUIET_SET_FIRST + 3, 4200);
    line_addr_t held = make_line(home, banks - 1, QUIET_SET_FIRST + 3, 4200);
    line_addr_t first_held = make_line(home, banks - 1, QUIET_SET_FIRST + 2, 4200);
    line_addr_t later = make_line(home, 0, QUIET_SET_FIRST + 2, 4200);
    probe_word_t row_bits;
    probe_word_t earlier_row;
    int way;
    start_complex();
    error_setup();
    enable_interrupts();

    // A tag and a directory error found by one lookup
    issue(node, 0, CMD_RD_SHARED, both);
    wait_idle();
    find_way(node, both, way, row_bits);
    dir_change(node, both, way, earlier_row);
    issue(node, 1, CMD_RD_SHARED, both);
    wait_idle();
    flip_dir(node, both, way, earlier_row, 1);
    ram_flip(tag_ram(node, bank_of(both, SIZE), way), set_of(both, SIZE), 'h1);
    issue(node, 2, CMD_RD_SHARED, both);
    wait_idle();
    expect_error(node, ERR_TAG_CE, bank_source(both), both);
    expect_error(node, ERR_DIR_CE, bank_source(both), both);
    log_order_free = 1;
    check_errors("tag and directory errors of one lookup");

    // A corrected and an uncorrected word in one data read
    issue(node, 3, CMD_RD_SHARED, held);
    issue(node, 3, CMD_EVICT_CLEAN, held);
    wait_idle();
    find_way(node, held, way, row_bits);
    flip_data(node, held, way, 0, 0, 72'h1);
    flip_data(node, held, way, 1, 0, 72'h6);
    issue(node, 4, CMD_RD_SHARED, held);
    wait_idle();
    expect_fill_poison(node, 4, 2'b10, 1'b0, "corrected and uncorrected beats");
    expect_error(node, ERR_DATA_UE, bank_source(held), held);
    expect_error(node, ERR_DATA_CE, bank_source(held), held, 0, 1);
    check_errors("corrected and uncorrected words of one read");

    // A second uncorrected error while the first is held in the log
    issue(node, 5, CMD_RD_SHARED, first_held);
    issue(node, 5, CMD_EVICT_CLEAN, first_held);
    issue(node, 5, CMD_RD_SHARED, later);
    issue(node, 5, CMD_EVICT_CLEAN, later);
    wait_idle();
    find_way(node, first_held, way, row_bits);
    flip_data(node, first_held, way, 1, 3, 72'h18);
    find_way(node, later, way, row_bits);
    flip_data(node, later, way, 0, 2, 72'h5);
    issue(node, 6, CMD_RD_SHARED, first_held);
    wait_idle();
    issue(node, 7, CMD_RD_SHARED, later);
    wait_idle();
    expect_error(node, ERR_DATA_UE, bank_source(first_held), first_held);
    expect_error(node, ERR_DATA_UE, bank_source(later), later);
    check_errors("uncorrected error while the log is held");
  endtask

  // ---------------------------------------------------------------------
  // Illegal core opcodes as protocol errors

  static task automatic test_error_protocol();
    line_addr_t line = make_line(NODES - 1, 0, QUIET_SET_FIRST + 3, 4300);
    start_complex();
    error_setup();
    enable_interrupts();
    for (int n = 0; n < NODES; n++) begin
      int slot = slot_of(n, n + 1);
      cmd_q[slot].push_back('{kind: CMD_RAW, addr: line + line_addr_t'(n), raw_op: 3'(5 + n % 3)});
      expected_errors[slot]++;
    end
    wait_idle();
    for (int n = 0; n < NODES; n++) begin
      if (expected_errors[slot_of(n, n + 1)] != 0)
        tb_error($sformatf("node %0d: illegal request not completed with an error", n));
      expect_error(n, ERR_CORE_OPCODE, sp_node_regs_pkg::SP_NODE_SOURCE_CORE_PORTS,
                   line + line_addr_t'(n));
    end
    check_errors("illegal opcodes");

    // The ports still serve a miss
    for (int n = 0; n < NODES; n++) issue(n, n + 1, CMD_READ, line);
    wait_idle();
    check_errors("miss after the illegal opcodes");
    if (ring_on()) unexpected_snoop_response();
  endtask

  // A SnpRsp that no home tracker waits for, put on the link from node 0 to its home, node 1
  static task automatic unexpected_snoop_response();
    line_addr_t line = make_line(1, 0, QUIET_SET_FIRST + 1, 4300);
    msg_hdr_t header = '0;
    int waited = 0;
    header.msg_type = MSG_SNP_RSP;
    header.src_node = 0;
    header.dst_node = 1;
    header.requester = '{io: 1'b0, node: 2'd2};
    header.home_txn = 3;
    header.addr = line;
    header.state = STATE_I;
    sp_top_fault_pkg::link_inject_flit = FLIT_BITS'(header);
    sp_top_fault_pkg::link_inject_class = CLASS_RSP;
    sp_top_fault_pkg::link_inject_name = "sp_top_tb.ring.hop[0].clockwise";
    sp_top_fault_pkg::link_swallow_class = CLASS_RSP;
    sp_top_fault_pkg::link_swallow_name = "sp_top_tb.ring.hop[0].counter_clockwise";
    sp_top_fault_pkg::link_swallow_pending = 1;
    sp_top_fault_pkg::link_inject_pending = 1;
    while ((sp_top_fault_pkg::link_inject_pending || sp_top_fault_pkg::link_swallow_pending) &&
           waited < 2000) begin
      tick();
      waited++;
    end
    if (sp_top_fault_pkg::link_inject_pending) fatal("the SnpRsp was never put on the link");
    if (sp_top_fault_pkg::link_swallow_pending) fatal("node 1 returned no credit for the SnpRsp");
    $display("[%0d] unexpected SnpRsp for line %h delivered to its home", cycle, line);
    expect_error(1, ERR_PROTOCOL, sp_node_regs_pkg::SP_NODE_SOURCE_HOME, line);
    check_errors("unexpected SnpRsp at the home");

    // The ring and the home still serve every node
    for (int n = 0; n < NODES; n++) begin
      issue(n, 5, CMD_RD_UNIQUE, line + line_addr_t'(8 * n));
      issue(n, 5, CMD_STORE, line + line_addr_t'(8 * n));
    end
    wait_idle();
    for (int n = 0; n < NODES; n++) issue((n + 2) % NODES, 6, CMD_READ, line + line_addr_t'(8 * n));
    issue(2, 7, CMD_READ, line);
    wait_idle();
    check_errors("traffic after the unexpected SnpRsp");
  endtask
endclass
