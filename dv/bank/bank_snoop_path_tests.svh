// Snoop path tests for takes and the worker slot

// Answer queue probes
bit         probe_answers;
line_addr_t answer_entries       [$];
int         answer_count_at_done;
longint     worker_done_cycle;

always @(posedge clk) begin
  if (!rst && probe_answers) begin
    if (u_bank.snoop_push_valid) begin
      answer_entries.push_back(u_bank.snoop_push_hdr.addr);
    end
    if (engine.done_valid && engine.done_tag[ENGINE_SNOOP_BIT]) begin
      answer_count_at_done = int'(u_bank.snoop_rsp_count);
      worker_done_cycle    = cycle;
    end
  end
end

// Wait until the bank reports idle
task automatic wait_idle(int limit);
  longint start;
  start = cycle;
  @(posedge clk);
  while (!idle) begin
    if (cycle - start > longint'(limit)) begin
      fail("bank not idle at the limit");
      report_hang();
      return;
    end
    @(posedge clk);
  end
endtask

// Wait for a request to finish, and fail rather than hang
task automatic finish_within(int c, int txn, int limit);
  longint start;
  start = cycle;
  while (present[c] != PRESENT_IDLE || out_valid[c][txn] || ack_queue[c].size() != 0) begin
    if (cycle - start > longint'(limit)) begin
      fail($sformatf("core %0d txn %0d not finished within %0d cycles", c, txn, limit));
      report_hang();
      return;
    end
    @(posedge clk);
  end
endtask

// A core takes the line unique, stores to it, and writes it back into the array
task automatic make_dirty_in_array(int c, line_addr_t line);
  single_request(c, CORE_RD_UNIQUE, line, 1'b0);
  golden[line]        = random_data();
  core_data[c][line]  = golden[line];
  core_state[c][line] = CORE_M;
  single_request(c, CORE_WB_DIRTY, line, 1'b0);
endtask

// Miss in the line's set with clean lines until the line is pushed as a victim
task automatic evict_to_buffer(int c, line_addr_t line, int first_tag);
  int set;
  int misses;
  set    = set_of_line(line);
  misses = 0;
  while (!pushed_lines.exists(
      line
  ) && (misses < 2 * WAYS)) begin
    single_request(c, CORE_RD_SHARED, make_line(set, first_tag + misses), 1'b0);
    wait_idle(500);
    misses++;
  end
  if (!pushed_lines.exists(line)) begin
    fail($sformatf("line %h not evicted after %0d misses in its set", line, misses));
  end else begin
    $display("[%0d] %h pushed to the writeback buffer after %0d misses", cycle, line, misses);
  end
endtask

// ---------------------------------------------------------------------
// A snoop takes the data of an unsent WB

task automatic test_wb_take();
  snoop_answer_t answer;
  line_addr_t    line;
  int            owner;
  int            reader;
  int            txn;
  bit            inv;
  bit            read_first;

  wb_takes         = 1'b1;
  home_from_memory = 1'b1;
  grant_s_pct      = 0;
  grant_m_pct      = 0;
  home_delay_min   = 20;
  home_delay_max   = 40;
  count_events     = 1'b1;

  for (int k = 0; k < 8; k++) begin
    line       = make_line(400 + k, 'h300);
    owner      = k % NUM_CORES;
    reader     = (k + 3) % NUM_CORES;
    inv        = k[0];
    read_first = k[1];
    $display("[%0d] trial %0d: %s of %h, read %s the snoop", cycle, k,
             inv ? "SnpInv" : "SnpShared", line, read_first ? "before" : "after");

    // Put the dirty line in the buffer and keep its WB there
    make_dirty_in_array(owner, line);
    wb_stall = 1'b1;
    evict_to_buffer((k + 5) % NUM_CORES, line, 'h310);

    // Check that a read of the line waits for the WB entry
    if (read_first) begin
      start_request(reader, CORE_RD_SHARED, line, 1'b0, txn);
      repeat (30) @(posedge clk);
      if (!out_valid[reader][txn] || home_pending.exists(line)) begin
        fail($sformatf("read of %h did not wait for its unsent writeback", line));
      end
    end

    // Snoop the line while its WB is held
    send_snoop(line, inv, 70 + k);
    wait_snoop_answer(line, 500, answer);
    if (!taken_data.exists(line)) begin
      fail($sformatf("snoop of %h answered without taking the unsent writeback", line));
    end
    if (answer.hdr.state != STATE_I) begin
      fail($sformatf(
           "snoop of %h in the writeback buffer answered %s", line, answer.hdr.state.name()));
    end
    if (!answer.hdr.has_data) begin
      fail($sformatf("snoop of %h in the writeback buffer answered without data", line));
    end else if (taken_data.exists(line) && (answer.data != taken_data[line])) begin
      fail($sformatf("snoop answer for %h differs from the taken line", line));
    end

    // Read the line again and see the data the snoop carried
    if (!read_first) begin
      start_request(reader, CORE_RD_SHARED, line, 1'b0, txn);
    end
    finish_within(reader, txn, 2000);
    if (!core_data[reader].exists(line) || (core_data[reader][line] != answer.data)) begin
      fail($sformatf("read of %h after the take does not return the snoop's data", line));
    end

    // Release the buffer and check that the taken WB never leaves
    wb_stall = 1'b0;
    drain(5000);
    if (wb_sends.exists(line)) begin
      fail($sformatf("writeback of %h sent %0d times after its take", line, wb_sends[line]));
    end
  end
  $display("  takes: %0d hits, %0d misses, %0d requests", take_hits, take_misses, take_requests);
  require(take_hits == 8, "take of every unsent writeback");

  // Random traffic with long-held WBs and snoops to the same lines
  $display("[%0d] snoops among random traffic with held writebacks", cycle);
  unique_pct    = 60;
  write_pct     = 30;
  writeback_pct = 10;
  grant_m_pct   = 30;
  wb_hold_min   = 40;
  wb_hold_max   = 200;
  make_pool(420, 2, 24);
  issuing = '1;
  for (int k = 0; k < 300; k++) begin
    repeat (between(1, 20)) @(posedge clk);
    line = pool[between(0, pool.size()-1)];
    if (!snoop_line_out.exists(line)) begin
      send_snoop(line, chance(50), k);
    end
    while (snoops_out > 6) begin
      @(posedge clk);
    end
  end
  drain(20000);
  snoop_answers.delete();
  report_counts();
  $display("  takes: %0d hits, %0d misses, %0d requests", take_hits, take_misses, take_requests);
  require(take_hits > 8, "take among random traffic");
endtask

// ---------------------------------------------------------------------
// The worker's answer finds its kept slot in a held answer queue

task automatic test_worker_slot();
  snoop_answer_t answer;
  line_addr_t    owned;
  line_addr_t    others      [$];
  int            owner;
  int            writer;
  int            ahead;
  int            released_at;
  int            position;
  bit            entered;
  longint        start;

  grant_s_pct   = 0;
  grant_m_pct   = 0;
  probe_answers = 1'b1;

  for (int trial = 0; trial < 4; trial++) begin
    owned  = make_line(440 + 8 * trial, 'h500);
    owner  = (2 * trial) % NUM_CORES;
    writer = (2 * trial + 1) % NUM_CORES;
    $display("[%0d] trial %0d: %s of %h owned by core %0d", cycle, trial,
             trial[0] ? "SnpShared" : "SnpInv", owned, owner);

    // A core owns one line dirty, and the array alone holds six lines dirty
    single_request(owner, CORE_RD_UNIQUE, owned, 1'b0);
    golden[owned]            = random_data();
    core_data[owner][owned]  = golden[owned];
    core_state[owner][owned] = CORE_M;
    others.delete();
    for (int f = 0; f < 6; f++) begin
      others.push_back(make_line(441 + 8 * trial + f, 'h500));
      make_dirty_in_array(writer, others[f]);
    end
    wait_idle(500);

    // Hold the answer output and the core snoop of the worker
    snoop_rsp_hold = 1'b1;
    hold_core_snoops = 1'b1;
    answer_entries.delete();
    worker_done_cycle = 0;
    send_snoop(owned, !trial[0], 80);
    start = cycle;
    while (!engine_snooped.exists(
        owned
    )) begin
      if (cycle - start > 200) begin
        fail($sformatf("snoop of %h sent no core snoop", owned));
        break;
      end
      @(posedge clk);
    end

    // Fill the answer queue behind it with Data answers
    foreach (others[f]) begin
      send_snoop(others[f], 1'b1, 81 + f);
    end
    repeat (100) @(posedge clk);
    $display("[%0d] answer queue holds %0d answers with the worker busy", cycle,
             u_bank.snoop_rsp_count);

    // Let the cores answer, while the output stays held
    hold_core_snoops = 1'b0;
    start = cycle;
    entered = 1'b0;
    while (!entered && (cycle - start < 200)) begin
      @(posedge clk);
      foreach (answer_entries[i]) begin
        entered |= answer_entries[i] == owned;
      end
    end
    ahead = 0;
    foreach (answer_entries[i]) begin
      if (answer_entries[i] == owned) begin
        break;
      end
      ahead++;
    end
    $display("[%0d] worker done at %0d with %0d answers queued", cycle, worker_done_cycle,
             answer_count_at_done);
    if (worker_done_cycle == 0) begin
      fail($sformatf("no engine done for the snoop of %h", owned));
    end else if (answer_count_at_done != SNOOP_RSP_DEPTH - 1) begin
      fail($sformatf(
           "%0d answers queued when the worker's done arrived, expected %0d and the kept slot",
           answer_count_at_done,
           SNOOP_RSP_DEPTH - 1
           ));
    end
    if (!entered) begin
      fail($sformatf("answer to the snoop of %h did not enter the held answer queue", owned));
    end else if (ahead != SNOOP_RSP_DEPTH - 1) begin
      fail($sformatf("%0d answers ahead of the worker's, expected %0d", ahead, SNOOP_RSP_DEPTH - 1
           ));
    end

    // Release the output, and the worker's answer leaves with the queue
    released_at = snoop_answers_taken;
    snoop_rsp_hold = 1'b0;
    wait_snoop_answer(owned, 200, answer);
    position = snoop_answer_order[owned] - released_at;
    $display("[%0d] output released, answer %0d of the queue was the worker's", cycle,
             position + 1);
    if (position >= SNOOP_RSP_DEPTH) begin
      fail($sformatf("answer to the snoop of %h left after %0d others", owned, position));
    end
    if (!answer.hdr.has_data || (answer.data != core_data[owner][owned])) begin
      fail($sformatf("answer to the snoop of %h lacks the core's dirty line", owned));
    end
    if (answer.hdr.state != (trial[0] ? STATE_S : STATE_I)) begin
      fail($sformatf("snoop of %h answered %s", owned, answer.hdr.state.name()));
    end
    foreach (others[f]) begin
      wait_snoop_answer(others[f], 200, answer);
      if ((answer.hdr.state != STATE_I) || !answer.hdr.has_data) begin
        fail($sformatf(
             "SnpInv of dirty line %h answered %s, data %0d",
             others[f],
             answer.hdr.state.name(),
             answer.hdr.has_data
             ));
      end
    end
    drain(5000);
  end
  probe_answers = 1'b0;
endtask

// ---------------------------------------------------------------------
// Poisoned core data stays poisoned in the array, the buffer and snoop answers

// A core takes the line unique and stores a line with the given poison
task automatic store_poisoned(int c, line_addr_t line, poison_t poison);
  single_request(c, CORE_RD_UNIQUE, line, 1'b0);
  golden[line]         = random_data();
  golden_poison[line]  = poison;
  core_data[c][line]   = golden[line];
  core_poison[c][line] = poison;
  core_state[c][line]  = CORE_M;
endtask

task automatic test_poison();
  snoop_answer_t answer;
  line_addr_t    line;
  int            fills_before;

  grant_s_pct = 0;
  grant_m_pct = 0;

  // WbDirty beats written poisoned, read back poisoned by another core
  for (int k = 0; k < 3; k++) begin
    line = make_line(440 + k, 'h320);
    $display("[%0d] WbDirty of %h with poison %b, then a read", cycle, line, poison_t'(k + 1));
    store_poisoned(0, line, poison_t'(k + 1));
    single_request(0, CORE_WB_DIRTY, line, 1'b0);
    fills_before = poison_fills;
    single_request(1, CORE_RD_SHARED, line, 1'b0);
    if (poison_fills != fills_before + 1) begin
      fail($sformatf("read of %h after a poisoned WbDirty came back clean", line));
    end
  end

  // Dirty data of a snooped core installed and forwarded with its poison
  for (int k = 0; k < 3; k++) begin
    line = make_line(444 + k, 'h320);
    $display("[%0d] read of %h held in M with poison %b by another core", cycle, line,
             poison_t'(k + 1));
    store_poisoned(2, line, poison_t'(k + 1));
    fills_before = poison_fills;
    single_request(3, CORE_RD_SHARED, line, 1'b0);
    if (poison_fills != fills_before + 1) begin
      fail($sformatf("read of %h from a poisoned owner came back clean", line));
    end
  end

  // Home snoops of poisoned lines, from a core and from the array
  for (int k = 0; k < 4; k++) begin
    line = make_line(448 + k, 'h320);
    if (k[0]) begin
      $display("[%0d] SnpInv of %h held poisoned %s", cycle, line,
               k[1] ? "in the array" : "by a core");
    end else begin
      $display("[%0d] SnpShared of %h held poisoned %s", cycle, line,
               k[1] ? "in the array" : "by a core");
    end
    store_poisoned(4, line, poison_t'(1 + k % 3));
    if (k[1]) begin
      single_request(4, CORE_WB_DIRTY, line, 1'b0);
    end
    send_snoop(line, k[0], 90 + k);
    wait_snoop_answer(line, 1000, answer);
    if (!answer.hdr.has_data || (answer.hdr.poison != poison_t'(1 + k % 3))) begin
      fail($sformatf("snoop answer for %h has data %0d poison %b, expected poison %b", line,
                     answer.hdr.has_data, answer.hdr.poison, poison_t'(1 + k % 3)));
    end
    drain(5000);
  end

  // Random traffic over a small pool, so poisoned lines are evicted and snooped
  $display("[%0d] random traffic with poisoned stores", cycle);
  poison_pct    = 40;
  write_pct     = 30;
  writeback_pct = 40;
  unique_pct    = 50;
  make_pool(460, 2, 24);
  run_traffic(15000);
  report_counts();
  $display("  poisoned: %0d stores, %0d fills, %0d writebacks, %0d snoop answers", poison_stores,
           poison_fills, poison_pushes, poison_snoop_answers);
  require(poison_pushes > 0, "poisoned victim pushed to the writeback buffer");
  require(poison_snoop_answers >= 4, "poisoned snoop answer of every directed snoop");
endtask
