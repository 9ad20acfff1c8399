// Coverage tests

localparam int COVER_SET_FIRST = 80;

class sp_top_cover_tests extends sp_top_poison_tests;
  // Fail the test when a case that it drives was never seen by its probe
  static function automatic void require_case(int seen, string what);
    if (seen == 0) tb_error($sformatf("%s was never reached", what));
    else $display("[%0d] %s reached %0d time(s)", cycle, what, seen);
  endfunction

  // Snoop a line held by a node, from another die or from the node's own I/O port
  static task automatic snoop_line(int node, line_addr_t line, int id);
    if (ring_on()) issue((node + 2) % NODES, 5, CMD_RD_SHARED, line);
    else io_read_line(node, id, line);
    wait_idle();
  endtask

  // Take a line into the node's array with no core copy left
  static task automatic place_clean(int node, int core, line_addr_t line);
    issue(node, core, CMD_RD_SHARED, line);
    issue(node, core, CMD_EVICT_CLEAN, line);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------
  // Tag and directory errors found by the lookup of a snoop

  static task automatic test_snoop_errors();
    int node = 0;
    int home = ring_on() ? 1 : 0;
    line_addr_t tag_ce_line = make_line(home, 0, COVER_SET_FIRST, 5100);
    line_addr_t tag_ue_line = make_line(home, banks - 1, COVER_SET_FIRST, 5100);
    line_addr_t dir_line = make_line(home, 0, COVER_SET_FIRST + 1, 5100);
    probe_word_t row_bits;
    probe_word_t earlier_row;
    int ce_way;
    int ue_way;
    int dir_way;
    start_complex();
    error_setup();
    enable_interrupts();
    sp_top_cover_pkg::clear();

    // Place the lines
    place_clean(node, 0, tag_ce_line);
    place_clean(node, 1, tag_ue_line);
    find_way(node, tag_ce_line, ce_way, row_bits);
    find_way(node, tag_ue_line, ue_way, row_bits);
    issue(node, 0, CMD_RD_SHARED, dir_line);
    wait_idle();
    find_way(node, dir_line, dir_way, row_bits);
    dir_change(node, dir_line, dir_way, earlier_row);
    issue(node, 2, CMD_RD_SHARED, dir_line);
    wait_idle();
    check_errors("set-up");

    // Flip one tag bit, corrected by the snoop's lookup, which then looks again
    ram_flip(tag_ram(node, bank_of(tag_ce_line, SIZE), ce_way), set_of(tag_ce_line, SIZE), 'h4);
    snoop_line(node, tag_ce_line, 1);
    require_case(sp_top_cover_pkg::snoop_errors_of(ERR_TAG_CE), "tag single-bit error at a snoop");
    expect_error(node, ERR_TAG_CE, bank_source(tag_ce_line), tag_ce_line);
    check_errors("tag single-bit error found by a snoop");

    // Flip two tag bits, so the snoop takes the way out of service and misses
    ram_flip(tag_ram(node, bank_of(tag_ue_line, SIZE), ue_way), set_of(tag_ue_line, SIZE), 'h3);
    snoop_line(node, tag_ue_line, 2);
    require_case(sp_top_cover_pkg::snoop_errors_of(ERR_TAG_UE), "tag double-bit error at a snoop");
    expect_error(node, ERR_TAG_UE, bank_source(tag_ue_line), tag_ue_line, 1);
    check_errors("tag double-bit error found by a snoop");

    // Break the directory word of a line two cores share. The snoop waits while the line is
    // written back and its cores are invalidated.
    flip_dir(node, dir_line, dir_way, earlier_row, 2);
    snoop_line(node, dir_line, 3);
    require_case(sp_top_cover_pkg::snoop_errors_of(ERR_DIR_UE),
                 "directory double-bit error at a snoop");
    expect_error(node, ERR_DIR_UE, bank_source(dir_line), dir_line);
    check_errors("directory double-bit error found by a snoop");
    for (int core = 0; core < NUM_CORES; core++)
    if (ref_model.state_of(dir_line, slot_of(node, core)) != STATE_I)
      tb_error($sformatf("%s still holds line %h after its directory error",
                         slot_name(slot_of(node, core)), dir_line));

    // Read every line back at the node
    issue(node, 3, CMD_READ, tag_ce_line);
    issue(node, 4, CMD_READ, tag_ue_line);
    issue(node, 5, CMD_READ, dir_line);
    wait_idle();
    check_errors("lines read back");
  endtask

  // ---------------------------------------------------------------------
  // One core keeps a bank busy with hits faster than its port drains them

  static task automatic test_response_queue_full();
    line_addr_t lines[$];
    int rounds = 0;
    start_complex();
    sp_top_cover_pkg::clear();

    // Place the lines in one bank
    for (int k = 0; k < 32; k++) lines.push_back(make_line(0, 0, COVER_SET_FIRST + k % 8, 5200 + k));
    foreach (lines[k]) begin
      issue(0, 0, CMD_RD_SHARED, lines[k]);
      issue(0, 0, CMD_EVICT_CLEAN, lines[k]);
    end
    wait_idle();

    // Read them back to back, each a hit in the bank and a miss in the core
    while (sp_top_cover_pkg::response_queue_full == 0 && rounds < 4) begin
      foreach (lines[k]) issue(0, 0, CMD_RD_SHARED, lines[k]);
      wait_idle();
      foreach (lines[k]) issue(0, 0, CMD_EVICT_CLEAN, lines[k]);
      wait_idle();
      rounds++;
    end
    $display("[%0d] %0d rounds of %0d hits from one core", cycle, rounds, lines.size());
    require_case(sp_top_cover_pkg::response_queue_full, "a full bank response queue");
  endtask

  // ---------------------------------------------------------------------
  // Misses with dirty victims in both banks at once, and the victims taken back unique at once

  // Take lines unique in one core, store to each and write each back. A core sends its requests
  // back to back only while no store waits at the head of its queue.
  static function automatic void make_dirty_lines(int node, int core, line_addr_t lines[$]);
    foreach (lines[k]) issue(node, core, CMD_RD_UNIQUE, lines[k]);
    foreach (lines[k]) issue(node, core, CMD_STORE, lines[k]);
    foreach (lines[k]) issue(node, core, CMD_WB_DIRTY, lines[k]);
  endfunction

  static function automatic void spread_dirty(int node, line_addr_t lines[$], int first_core);
    line_addr_t per_core[NUM_CORES][$];
    foreach (lines[k]) per_core[(first_core + k) % NUM_CORES].push_back(lines[k]);
    for (int core = 0; core < NUM_CORES; core++) make_dirty_lines(node, core, per_core[core]);
  endfunction

  static task automatic test_dirty_victim_burst();
    int home = ring_on() ? 1 : 0;
    int sets = 2;
    line_addr_t old_lines[$];
    line_addr_t new_lines[$];
    int round = 0;
    start_complex();
    sp_top_cover_pkg::clear();

    // Fill every way of two sets of each bank with lines dirty in the array alone
    for (int bank = 0; bank < banks; bank++)
    for (int set = 0; set < sets; set++)
    for (int way = 0; way < WAYS; way++)
    old_lines.push_back(make_line(home, bank, COVER_SET_FIRST + set, 5300 + way));
    spread_dirty(0, old_lines, 0);
    wait_idle();
    $display("[%0d] %0d lines dirty in the arrays", cycle, old_lines.size());

    // Each round misses on every set at once while the home holds its memory writes, so the
    // writebacks back up, and takes the evicted lines back unique right behind them
    while (round < 4 && (sp_top_cover_pkg::reservations_refused == 0 ||
                         sp_top_cover_pkg::granted_of(STATE_M) == 0)) begin
      new_lines.delete();
      for (int bank = 0; bank < banks; bank++)
      for (int set = 0; set < sets; set++)
      for (int k = 0; k < WAYS / 2; k++)
      new_lines.push_back(make_line(home, bank, COVER_SET_FIRST + set, 5400 + 16 * round + k));
      mem_write_hold[home] = 1;
      spread_dirty(0, new_lines, 0);
      spread_dirty(0, old_lines, 3);
      tick(1500);
      mem_write_hold[home] = 0;
      wait_idle();
      round++;
      $display("[%0d] round %0d: %0d reservations refused, %0d Data M taken by the cache agent",
               cycle, round, sp_top_cover_pkg::reservations_refused,
               sp_top_cover_pkg::granted_of(STATE_M));
    end
    require_case(sp_top_cover_pkg::reservations_refused, "a refused writeback buffer reservation");
    require_case(sp_top_cover_pkg::granted_of(STATE_M), "Data M taken by the cache agent");
  endtask
endclass
