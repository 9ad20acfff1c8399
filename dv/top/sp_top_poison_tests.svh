// Poison through the cores

localparam int POISON_SET = 48;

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
endclass
