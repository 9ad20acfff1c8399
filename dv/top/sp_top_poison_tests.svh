// Poison through the cores

localparam int POISON_SET = 48;
localparam int PARTIAL_CASES = 7;

// Partial write to a poisoned half line: the poison before, the bytes written, the poison after
typedef struct {
  string   name;
  poison_t poison;
  bit      whole_low;
  bit      part_low;
  bit      whole_high;
  bit      part_high;
  poison_t expected;
} partial_case_t;

class sp_top_poison_tests extends sp_top_snoop_off_tests;
  // Poison a memory line and tell the model
  static function automatic void poison_memory(int home, line_addr_t line, poison_t poison);
    mem_poison[home][line] = poison;
    ref_model.poison_source(line, poison, "RUSER");
  endfunction

  // Take a poisoned memory line unique into one core and store to a poisoned and a clean word
  static task automatic take_and_store(int node, int core, int home, line_addr_t line,
                                       poison_t poison);
    int slot = slot_of(node, core);
    int poisoned_beat = poison[0] ? 0 : 1;
    issue(node, core, CMD_RD_UNIQUE, line);
    wait_idle();
    expect_fill_poison(node, core, poison, 1'b0, "poisoned memory line taken unique");
    if (last_fill_state[slot] != STATE_E && last_fill_state[slot] != STATE_M)
      fatal($sformatf(
            "%s took line %h in %s", slot_name(slot), line, state_name(last_fill_state[slot])));

    // Clear the poison of the stale memory copy, so that only the core's data can bring it back
    mem_poison[home].delete(line);

    // Store one word in the poisoned beat and one in the clean beat
    store_word_set[slot]   = 1;
    store_word_index[slot] = poisoned_beat * WORDS_PER_LINE / BEATS_PER_LINE + 1;
    issue(node, core, CMD_STORE, line);
    wait_idle();
    store_word_index[slot] = (1 - poisoned_beat) * WORDS_PER_LINE / BEATS_PER_LINE + 2;
    issue(node, core, CMD_STORE, line);
    wait_idle();
    store_word_set[slot] = 0;
    $display("[%0d] %s holds line %h in M, poisoned on beats %b after two stores", cycle,
             slot_name(slot), line, poison);
  endtask

  static function automatic void expect_memory_poison(int home, line_addr_t line, poison_t poison,
                                                      string what);
    poison_t stored = mem_poison[home].exists(line) ? mem_poison[home][line] : '0;
    if (!mem_written(home, line))
      tb_error($sformatf("%s: line %h not written to memory", what, line));
    else if (stored != poison)
      tb_error(
          $sformatf(
          "%s: line %h written to memory with poison %b, expected %b", what, line, stored, poison));
  endfunction

  // Read by the I/O port of a node, SLVERR on the poisoned beats, logged at that node
  static task automatic io_read_poisoned(int node, int id, line_addr_t line, poison_t poison,
                                         string step);
    io_read_expect(node, id, line, poison);
    wait_idle();
    expect_error(node, ERR_IO_SLVERR, sp_node_regs_pkg::SP_NODE_SOURCE_IO, line);
    check_errors(step);
  endtask

  // A full-line I/O write clears the poison for every later reader
  static task automatic overwrite_line(int io_node, int node, int core, line_addr_t line);
    io_write_line(io_node, 6, line, '1);
    wait_idle();
    issue(node, core, CMD_READ, line);
    wait_idle();
    expect_fill_poison(node, core, 2'b00, 1'b0, "line read after a full-line I/O write");
    io_read_line(io_node, 7, line);
    wait_idle();
    check_errors("poison cleared by a full-line I/O write");
  endtask

  // ---------------------------------------------------------------------
  // Poisoned fill modified by a core and written back (design review R7)

  static task automatic test_poison_core_wb();
    int home = NODES - 1;
    int writer = 0;
    int reader = ring_on() ? 1 : 0;
    int io_node = ring_on() ? 2 : 0;
    int slot = slot_of(writer, 0);
    poison_t poison = 2'b01;
    line_addr_t line = make_line(home, 0, POISON_SET, 4400);
    longint unsigned start;
    probe_word_t row_bits;
    int way;
    start_complex();
    error_setup();
    enable_interrupts();
    poison_memory(home, line, poison);

    // Poisoned fill, two stores and a WbDirty with the poison on the write data channel
    take_and_store(writer, 0, home, line, poison);
    issue(writer, 0, CMD_WB_DIRTY, line);
    wait_idle();
    if (poisoned_wb_beats[slot] != 1)
      fatal($sformatf(
            "%s sent %0d poisoned writeback beats, expected 1",
            slot_name(
                slot
            ),
            poisoned_wb_beats[slot]
            ));
    check_errors("poisoned line written back by a core");

    // Stored in the array with the poison pattern on that beat
    find_way(writer, line, way, row_bits, poison);
    if (way >= 0) check_stored(writer, line, row_bits, poison);
    $display("[%0d] node %0d stores the written-back line %h in way %0d", cycle, writer, line, way);

    // A second core of the node hits it poisoned
    issue(writer, 1, CMD_READ, line);
    wait_idle();
    expect_fill_poison(writer, 1, poison, 1'b0, "hit on a line written back poisoned");
    check_errors("hit on a line written back poisoned");

    // A core of another node gets it through a snoop of the writer's node, and memory gets it too
    if (reader != writer) begin
      start = cycle;
      mem_write_log[home].delete();
      issue(reader, 2, CMD_READ, line);
      wait_idle();
      expect_fill_poison(reader, 2, poison, 1'b0, "line snooped from the writer's node");
      check_ring_data(line, writer, home, poison, 1'b0, start, MSG_SNP_RSP);
      check_ring_data(line, home, reader, poison, 1'b0, start, MSG_DATA);
      expect_memory_poison(home, line, poison, "snoop data of a line written back poisoned");
      check_errors("line read by another node");
    end else begin
      mem_write_log[home].delete();
      evict_by_set(writer, 3, line, 1);
      expect_memory_poison(home, line, poison, "eviction of a line written back poisoned");
      issue(writer, 2, CMD_READ, line);
      wait_idle();
      expect_fill_poison(writer, 2, poison, 1'b0, "line read back from memory");
      check_errors("line evicted and read back");
    end

    // The I/O port answers SLVERR on the poisoned beat
    io_read_poisoned(io_node, 1, line, poison, "line read by the I/O port");
    overwrite_line(io_node, reader, 4, line);
    $display(
        "[%0d] core writeback kept the poison of line %h through the array, %s and the I/O port",
        cycle, line, pick(reader != writer, "the ring", "memory"));
  endtask

  // ---------------------------------------------------------------------
  // Poisoned line taken from a core by a snoop (design review R7)

  // A core of the node reads a line that another core holds in M, so the engine snoops it
  static task automatic local_snoop(int home, int io_node);
    int node = 0;
    int slot = slot_of(node, 0);
    poison_t poison = 2'b10;
    line_addr_t line = make_line(home, banks - 1, POISON_SET, 4500);
    poison_memory(home, line, poison);
    take_and_store(node, 0, home, line, poison);

    // Core 1 reads it, and core 0 answers the snoop with the poisoned data
    issue(node, 1, CMD_READ, line);
    wait_idle();
    if (poisoned_snoop_beats[slot] != 1)
      fatal($sformatf(
            "%s sent %0d poisoned snoop beats, expected 1",
            slot_name(
                slot
            ),
            poisoned_snoop_beats[slot]
            ));
    expect_fill_poison(node, 1, poison, 1'b0, "line snooped from another core of the node");
    check_errors("local snoop of a poisoned line");

    // A third core hits it, memory gets it on eviction, and the I/O port answers SLVERR
    issue(node, 2, CMD_READ, line);
    wait_idle();
    expect_fill_poison(node, 2, poison, 1'b0, "hit after the local snoop");
    mem_write_log[home].delete();
    evict_by_set(node, 3, line, 1);
    expect_memory_poison(home, line, poison, "eviction after the local snoop");
    issue(node, 4, CMD_READ, line);
    wait_idle();
    expect_fill_poison(node, 4, poison, 1'b0, "line read again after the eviction");
    check_errors("line read after the local snoop");
    io_read_poisoned(io_node, 2, line, poison, "locally snooped line read by the I/O port");
    overwrite_line(io_node, node, 5, line);
    $display("[%0d] snoop data of core 0 kept the poison of line %h", cycle, line);
  endtask

  // A core of another node reads a line that a core holds in M, shared or unique
  static task automatic remote_snoop(int home, bit take_unique);
    int owner = 0;
    int requester = 1;
    int third = 2;
    int slot = slot_of(owner, 4);
    poison_t poison = take_unique ? 2'b10 : 2'b01;
    line_addr_t line = make_line(home, 0, POISON_SET + 1, take_unique ? 4700 : 4600);
    string kind = take_unique ? "RdUnique" : "RdShared";
    longint unsigned start;
    poisoned_snoop_beats[slot] = 0;
    poison_memory(home, line, poison);
    take_and_store(owner, 4, home, line, poison);

    // The home snoops the owner's node, which snoops the core
    start = cycle;
    mem_write_log[home].delete();
    issue(requester, 5, take_unique ? CMD_RD_UNIQUE : CMD_RD_SHARED, line);
    issue(requester, 5, CMD_LOAD, line);
    wait_idle();
    if (poisoned_snoop_beats[slot] != 1)
      fatal($sformatf(
            "%s: %s sent %0d poisoned snoop beats, expected 1",
            kind,
            slot_name(
                slot
            ),
            poisoned_snoop_beats[slot]
            ));
    expect_fill_poison(requester, 5, poison, 1'b0, $sformatf(
                       "%s of a line held poisoned by a core", kind));
    check_ring_data(line, owner, home, poison, 1'b0, start, MSG_SNP_RSP);
    check_ring_data(line, home, requester, poison, 1'b0, start, MSG_DATA);
    if (!take_unique) expect_memory_poison(home, line, poison, "snoop data for a RdShared");
    check_errors($sformatf("%s snoop of a core's poisoned line", kind));

    // A third node's core and the home's I/O port read it
    issue(third, 6, CMD_READ, line);
    wait_idle();
    expect_fill_poison(third, 6, poison, 1'b0, $sformatf("third reader after the %s", kind));
    check_errors($sformatf("third reader after the %s", kind));
    io_read_poisoned(home, 3, line, poison, $sformatf("I/O read after the %s", kind));
    overwrite_line(home, third, 7, line);
    $display("[%0d] %s snoop of node %0d core 4 kept the poison of line %h", cycle, kind, owner,
             line);
  endtask

  static task automatic test_poison_snoop();
    int home = NODES - 1;
    start_complex();
    error_setup();
    enable_interrupts();
    local_snoop(home, ring_on() ? 2 : 0);
    if (ring_on()) begin
      remote_snoop(home, 1'b0);
      remote_snoop(home, 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------
  // I/O partial writes to poisoned lines

  static function automatic partial_case_t partial_case(int index);
    case (index)
      0: return '{"part of both poisoned halves", 2'b11, 0, 1, 0, 1, 2'b11};
      1: return '{"part of the poisoned low half", 2'b01, 0, 1, 0, 0, 2'b01};
      2: return '{"part of the poisoned high half, all of the low", 2'b10, 1, 0, 0, 1, 2'b10};
      3: return '{"all of the low half, part of the high, both poisoned", 2'b11, 1, 0, 0, 1, 2'b10};
      4: return '{"all of the poisoned high half", 2'b10, 0, 0, 1, 0, 2'b00};
      5: return '{"part of the low half, the high poisoned", 2'b10, 0, 1, 0, 0, 2'b10};
      default: return '{"all of the high half, the low poisoned", 2'b01, 0, 0, 1, 0, 2'b01};
    endcase
  endfunction

  // Some but not all bytes of a half line
  static function automatic logic [BEAT_BYTES-1:0] part_of_half();
    logic [BEAT_BYTES-1:0] lanes;
    do begin
      lanes = $urandom();
    end while (lanes == '0 || lanes == '1);
    return lanes;
  endfunction

  static function automatic byte_mask_t partial_mask(partial_case_t test_case);
    byte_mask_t mask = '0;
    if (test_case.whole_low) mask[BEAT_BYTES-1:0] = '1;
    if (test_case.part_low) mask[BEAT_BYTES-1:0] = part_of_half();
    if (test_case.whole_high) mask[LINE_BYTES-1:BEAT_BYTES] = '1;
    if (test_case.part_high) mask[LINE_BYTES-1:BEAT_BYTES] = part_of_half();
    return mask;
  endfunction

  // Compare the stored line, byte by byte, and its poison with the model after a write
  static function automatic void expect_memory_line(int home, line_addr_t line, byte_mask_t mask,
                                                    poison_t poison, string what);
    line_data_t stored = mem_data[home].exists(line) ? mem_data[home][line] : initial_line(line);
    line_data_t expected = ref_model.value(line);
    int written_wrong = 0;
    int kept_wrong = 0;
    expect_memory_poison(home, line, poison, what);
    if (ref_model.poison_of(line) != poison)
      tb_error($sformatf(
               "%s: the model holds line %h poisoned on beats %b, expected %b",
               what,
               line,
               ref_model.poison_of(
                   line
               ),
               poison
               ));
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (stored[b*8+:8] == expected[b*8+:8]) continue;
      if (mask[b]) written_wrong++;
      else kept_wrong++;
    end
    if (written_wrong != 0 || kept_wrong != 0)
      tb_error($sformatf(
               "%s: line %h in memory has %0d written and %0d kept bytes wrong",
               what,
               line,
               written_wrong,
               kept_wrong
               ));
  endfunction

  // Read a line by the I/O port, SLVERR on the poisoned beats, and check the clean beats' bytes.
  // The read of a clean half is answered OKAY but still logged, because its Data is poisoned.
  static task automatic io_read_halves(int node, int id, line_addr_t line, poison_t poison,
                                       string step);
    if (poison == '0) begin
      io_read_line(node, id, line);
      wait_idle();
      check_errors(step);
      return;
    end
    io_read_poisoned(node, id, line, poison, step);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (poison[beat]) continue;
      io_send(node, io_burst(
              IO_READ, id, byte_addr(line) + PA_BITS'(beat * BEAT_BYTES), 1, 5, AXI_INCR));
      wait_idle();
      expect_error(node, ERR_IO_SLVERR, sp_node_regs_pkg::SP_NODE_SOURCE_IO, line);
      check_errors($sformatf("%s, clean half", step));
    end
  endtask

  // A core read fills the line with the poison of each half, and the model checks its clean bytes
  static task automatic core_read_poison(int node, int core, line_addr_t line, poison_t poison,
                                         string step);
    issue(node, core, CMD_READ, line);
    wait_idle();
    expect_fill_poison(node, core, poison, 1'b0, step);
    check_errors(step);
  endtask

  // Partial writes to lines that memory holds poisoned and no cache holds
  static task automatic poison_partial_round(int io_node, int home, int reader, int tag_base);
    for (int index = 0; index < PARTIAL_CASES; index++) begin
      partial_case_t test_case = partial_case(index);
      line_addr_t line = make_line(home, index % banks, POISON_SET + 2, tag_base + index);
      byte_mask_t mask = partial_mask(test_case);
      string step = $sformatf("home %0d, %s", home, test_case.name);
      poison_memory(home, line, test_case.poison);

      // Write part of the line, which reaches memory as a masked write with no snoop
      io_clear_stats();
      io_write_line(io_node, index, line, mask);
      wait_idle();
      $display("[%0d] %s: node %0d wrote line %h (mask %h) poisoned on beats %b", cycle, step,
               io_node, line, mask, test_case.poison);
      if (ring_on() && ring_snoops() != 0)
        tb_error($sformatf("%s: %0d snoops for a line no node holds", step, ring_snoops()));
      expect_memory_line(home, line, mask, test_case.expected, step);
      check_errors($sformatf("%s, write", step));

      // Read it back by the I/O port and a core
      io_read_halves(io_node, index + 8, line, test_case.expected, $sformatf("%s, I/O read", step));
      core_read_poison(reader, index % NUM_CORES, line, test_case.expected, $sformatf(
                       "%s, core read", step));
      $display("[%0d] %s: line %h reads back poisoned on beats %b", cycle, step, line,
               test_case.expected);
    end
  endtask

  static task automatic test_io_poison_partial();
    int io_node = 0;
    start_complex();
    error_setup();
    enable_interrupts();
    if (ring_on()) begin
      poison_partial_round(io_node, 2, 1, 4800);
      poison_partial_round(io_node, io_node, 3, 4820);
    end else begin
      poison_partial_round(io_node, io_node, io_node, 4800);
    end
  endtask

  // Partial writes to lines that another node holds poisoned in M, in a core or in its cache
  static task automatic test_io_poison_partial_owned();
    int io_node = 0;
    int owner = 1;
    int home = 2;
    int third = 3;
    start_complex();
    error_setup();
    enable_interrupts();
    for (int in_cache = 0; in_cache < 2; in_cache++) begin
      for (int index = 0; index < PARTIAL_CASES; index++) begin
        partial_case_t test_case = partial_case(index);
        line_addr_t line = make_line(
            home, index % banks, POISON_SET + 3, 4840 + 20 * in_cache + index
        );
        byte_mask_t mask = partial_mask(test_case);
        string holder = pick(in_cache == 1, "cache", "core");
        string step = $sformatf("%s owner, %s", holder, test_case.name);
        longint unsigned start;

        // Give the owner the line in M with the poison, and clean the memory copy
        poison_memory(home, line, test_case.poison);
        take_and_store(owner, 4, home, line, test_case.poison);
        if (in_cache == 1) begin
          issue(owner, 4, CMD_WB_DIRTY, line);
          wait_idle();
        end
        check_errors($sformatf("%s, owner set up", step));

        // Write part of the line, merged at the home with the owner's data
        io_clear_stats();
        start = cycle;
        io_write_line(io_node, index, line, mask);
        wait_idle();
        $display("[%0d] %s: node %0d wrote line %h (mask %h) held by node %0d, %0d ring snoops",
                 cycle, step, io_node, line, mask, owner, ring_snoops());
        check_ring_data(line, owner, home, test_case.poison, 1'b0, start, MSG_SNP_RSP);
        expect_memory_line(home, line, mask, test_case.expected, step);
        check_errors($sformatf("%s, write", step));

        // Read it on the owner's node, a third node and the I/O port
        core_read_poison(owner, 6, line, test_case.expected, $sformatf("%s, owner node read", step
                         ));
        core_read_poison(third, index % NUM_CORES, line, test_case.expected, $sformatf(
                         "%s, third node read", step));
        io_read_halves(io_node, index + 8, line, test_case.expected, $sformatf("%s, I/O read", step
                       ));
        $display("[%0d] %s: line %h reads back poisoned on beats %b on two nodes", cycle, step,
                 line, test_case.expected);
      end
    end
  endtask
endclass
