// Top-level tests

localparam int ACTIVE_TIMEOUT = 6000;
localparam int IDLE_TIMEOUT = 20000;
localparam int HIT_LATENCY_TARGET = 14;
localparam int STREAM_TARGET_PERCENT = 80;
localparam int STREAM_CYCLES = 20000;
localparam int STORE_STREAM_CYCLES = STREAM_CYCLES / 4;

int banks = cfg_banks(SIZE);
longint unsigned stats_start;

// Tag pipeline slots used on node 0. A reply pass touches only the data array and is not counted.
logic [MAX_BANKS-1:0] tag_slot_used;
longint unsigned tag_slots;

for (genvar b = 0; b < MAX_BANKS; b++) begin : tag_slot_probe
  if (b < cfg_banks(SIZE)) begin : used
    assign tag_slot_used[b] = nodes[0].dut.g_bank[b].u_bank.u_pipe.op_r.valid &&
        (nodes[0].dut.g_bank[b].u_bank.u_pipe.op_r.kind != sp_bank_pkg::PASS_REPLY);
  end else begin : unused
    assign tag_slot_used[b] = 1'b0;
  end
end

always @(posedge clk) tag_slots += longint'($countones(tag_slot_used));

// Print the result once, even when a later step reaches here again
bit finished;

function automatic void finish_test();
  if (finished) return;
  finished = 1;
  $display("[%0d] reference model checked %0d fills, %0d loads, %0d snoop lines, %0d memory writes",
           cycle, ref_model.checked_fills, ref_model.checked_loads, ref_model.checked_snoop_data,
           ref_model.checked_memory_writes);
  if (errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s: %s", test_name, first_error);
  $finish;
endfunction

class sp_top_tests;
  // Wait on falling edges, so stimulus never races the rising edge
  static task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  static function automatic void clear_stats();
    stats_start = cycle;
    for (int slot = 0; slot < CORE_SLOTS; slot++) begin
      requests_sent[slot] = 0;
      fills_done[slot] = 0;
      grants_done[slot] = 0;
      wb_comps_done[slot] = 0;
      error_fills[slot] = 0;
      snoops_seen[slot] = 0;
      stores_done[slot] = 0;
      loads_done[slot] = 0;
      fill_beats[slot] = 0;
      data_beats[slot] = 0;
      wdata_beats[slot] = 0;
      latency_min[slot] = 0;
      latency_max[slot] = 0;
      latency_sum[slot] = 0;
      latency_count[slot] = 0;
      last_latency[slot] = -1;
    end
    for (int n = 0; n < MAX_NODES; n++) begin
      mem_reads[n]  = 0;
      mem_writes[n] = 0;
      mem_read_log[n].delete();
      mem_write_log[n].delete();
    end
    for (int link = 0; link < 2 * MAX_NODES; link++) begin
      link_messages[link] = 0;
      link_flits[link] = 0;
      link_snoops[link] = 0;
      link_retries[link] = 0;
    end
  endfunction

  static function automatic void configure_defaults();
    for (int slot = 0; slot < CORE_SLOTS; slot++) begin
      cmd_q[slot].delete();
      pool[slot].delete();
      random_on[slot]   = 0;
      random_rate[slot] = 0;
      for (int action = 0; action < NUM_ACTIONS; action++) weight[slot][action] = 0;
      snoop_credits[slot] = $urandom_range(8, 1);
      ack_delay_max[slot] = 6;
      snoop_delay_max[slot] = 10;
      snoop_keeps_shared[slot] = 0;
      drop_after_fill[slot] = 0;
      store_after_fill[slot] = 0;
      wb_after_store[slot] = 0;
      expected_errors[slot] = 0;
      first_credit_cycle[slot] = 0;
      first_request_cycle[slot] = 0;
      active_rise_cycle[slot] = 0;
    end
    mem_latency_min = 8;
    mem_latency_max = 60;
    bp_phase = PHASE_FULL_RATE;
    clear_stats();
  endfunction

  static function automatic int slots();
    return NODES * NUM_CORES;
  endfunction

  // Stop the test when a step cannot go on, and hold the calling process until the end
  static task automatic fatal(string message);
    tb_error(message);
    finish_test();
    forever @(posedge clk);
  endtask

  static function automatic bit all_active();
    for (int slot = 0; slot < slots(); slot++) if (!core_active_seen[slot]) return 0;
    return 1;
  endfunction

  static task automatic wait_active();
    for (int i = 0; i < ACTIVE_TIMEOUT; i++) begin
      if (all_active()) begin
        $display("[%0d] every core port is active", cycle);
        return;
      end
      tick();
    end
    fatal($sformatf("core_active not high on every port %0d cycles after reset", ACTIVE_TIMEOUT));
  endtask

  // Reset every node together and release them up to skew cycles apart
  static task automatic reset_complex(int skew);
    int release_at[NODES];
    node_rst = '1;
    tick(MAX_LINK_DELAY + 12);
    ref_model.reset();
    for (int n = 0; n < NODES; n++) release_at[n] = (skew == 0) ? 0 : $urandom_range(skew, 0);
    for (int t = 0; t <= skew; t++) begin
      for (int n = 0; n < NODES; n++) if (release_at[n] == t) node_rst[n] = 1'b0;
      tick();
    end
    $display("[%0d] reset released, skew up to %0d cycles", cycle, skew);
  endtask

  static task automatic start_complex();
    reset_complex(0);
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
  endtask

  static task automatic wait_idle();
    for (int i = 0; i < IDLE_TIMEOUT; i++) begin
      if (!work_pending()) return;
      tick();
    end
    show_pending();
    fatal($sformatf("work still pending %0d cycles later", IDLE_TIMEOUT));
  endtask

  static function automatic void issue(int node, int core, cmd_kind_e kind, line_addr_t addr);
    cmd_q[slot_of(node, core)].push_back('{kind: kind, addr: addr, raw_op: 3'd0});
  endfunction

  static function automatic int ring_messages();
    int total = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) total += link_messages[link];
    return total;
  endfunction

  static function automatic int ring_snoops();
    int total = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) total += link_snoops[link];
    return total;
  endfunction

  static function automatic int memory_reads();
    int total = 0;
    for (int n = 0; n < MAX_NODES; n++) total += mem_reads[n];
    return total;
  endfunction

  // Ring hops between two nodes
  static function automatic int hops(int from, int to);
    int distance = (to - from + MAX_NODES) % MAX_NODES;
    return (distance == 2) ? 2 : (distance == 0 ? 0 : 1);
  endfunction

  static function automatic int total_fills();
    int total = 0;
    for (int slot = 0; slot < slots(); slot++) total += fills_done[slot] + grants_done[slot];
    return total;
  endfunction

  // Each line read once from its home memory and nowhere else
  static function automatic void check_memory_reads(line_addr_t lines[$]);
    int seen[line_addr_t];
    foreach (lines[i]) seen[lines[i]] = 0;
    for (int n = 0; n < NODES; n++) begin
      foreach (mem_read_log[n][i]) begin
        line_addr_t line = mem_read_log[n][i];
        if (!seen.exists(line)) tb_error($sformatf("memory of node %0d read line %h", n, line));
        else seen[line]++;
      end
    end
    foreach (seen[line])
    if (seen[line] != 1) tb_error($sformatf("line %h read %0d times from memory", line, seen[line]));
  endfunction

  static function automatic void expect_fill(int node, int core, core_fill_kind_e kind,
                                             bit unique_state);
    int slot = slot_of(node, core);
    state_e state = last_fill_state[slot];
    if (last_fill_kind[slot] != kind)
      tb_error(
          $sformatf(
          "%s: last completion kind %0d, expected %0d", slot_name(slot), last_fill_kind[slot], kind));
    if (unique_state && state != STATE_E && state != STATE_M)
      tb_error($sformatf("%s: granted %s to a unique request", slot_name(slot), state_name(state)));
  endfunction

  // One miss from one core, checked for its memory reads and ring messages
  static task automatic single_miss(int node, int core, line_addr_t line, cmd_kind_e kind,
                                    int ring_expected);
    int slot = slot_of(node, core);
    line_addr_t lines[$];
    clear_stats();
    issue(node, core, kind, line);
    wait_idle();
    issue(node, core, CMD_LOAD, line);
    wait_idle();
    lines.push_back(line);
    if (fills_done[slot] != 1)
      tb_error($sformatf("%s: %0d fills for line %h", slot_name(slot), fills_done[slot], line));
    expect_fill(node, core, CORE_FILL_DATA, kind == CMD_RD_UNIQUE);
    check_memory_reads(lines);
    if (ring_messages() != ring_expected)
      tb_error($sformatf(
               "line %h: %0d ring messages, expected %0d", line, ring_messages(), ring_expected));
    if (ring_snoops() != 0)
      tb_error($sformatf("line %h: %0d snoops on the ring", line, ring_snoops()));
    $display("[%0d] node %0d core %0d %s line %h (home %0d): %s in %0d cycles, %0d ring messages",
             cycle, node, core, kind.name(), line, home_node(line), state_name(last_fill_state[slot]
             ), last_latency[slot], ring_messages());
  endtask

  // Miss to each remote home from two requesters
  static task automatic test_remote_read();
    start_complex();
    if (!RING_EN || NODES != MAX_NODES) fatal("needs the four-node ring");
    for (int requester = 0; requester < NODES; requester += 3) begin
      for (int home = 0; home < NODES; home++) begin
        line_addr_t line;
        if (home == requester) continue;
        line = make_line(home, home % banks, 5 + requester, 32 + requester);
        single_miss(requester, (home + 2 * requester) % NUM_CORES, line, CMD_RD_SHARED, 2 * hops(
                    requester, home));
      end
    end
  endtask

  // Miss to the requester's own home, which never enters the ring
  static task automatic test_local_read();
    start_complex();
    for (int n = 0; n < NODES; n++) begin
      line_addr_t line = make_line(n, n % banks, 9, 48 + n);
      single_miss(n, (3 * n + 1) % NUM_CORES, line, CMD_RD_SHARED, 0);
    end
  endtask

  // Second read of a line the node holds, after the first reader has let it go
  static task automatic hit_after(int node, int first_core, int second_core, line_addr_t line,
                                  bit dirty);
    int slot = slot_of(node, second_core);
    if (dirty) begin
      issue(node, first_core, CMD_RD_UNIQUE, line);
      issue(node, first_core, CMD_STORE, line);
      issue(node, first_core, CMD_WB_DIRTY, line);
    end else begin
      issue(node, first_core, CMD_RD_SHARED, line);
      issue(node, first_core, CMD_EVICT_CLEAN, line);
    end
    wait_idle();
    tick(20);
    clear_stats();
    issue(node, second_core, CMD_RD_SHARED, line);
    issue(node, second_core, CMD_LOAD, line);
    wait_idle();
    expect_fill(node, second_core, CORE_FILL_DATA, 0);
    if (memory_reads() != 0) tb_error($sformatf("hit on line %h read memory", line));
    if (ring_messages() != 0)
      tb_error($sformatf("hit on line %h sent %0d ring messages", line, ring_messages()));
    $display("[%0d] node %0d core %0d hit on %s line %h (home %0d): %s in %0d cycles", cycle, node,
             second_core, pick(dirty, "dirty", "clean"), line, home_node(line), state_name(
             last_fill_state[slot]), last_latency[slot]);
  endtask

  static task automatic test_read_hit();
    start_complex();
    for (int n = 0; n < NODES; n += 2) begin
      int remote = (n + 1) % NODES;
      hit_after(n, 1, 0, make_line(n, 0, 11, 64 + n), 0);
      hit_after(n, 0, 0, make_line(remote, banks - 1, 12, 64 + n), 0);
      hit_after(n, 2, 3, make_line(n, banks - 1, 13, 64 + n), 1);
      hit_after(n, 4, 5, make_line(remote, 0, 14, 64 + n), 1);
    end
  endtask

  // RdUnique miss to every home, a store, a writeback and a read by another core
  static task automatic test_read_unique();
    start_complex();
    for (int home = 0; home < NODES; home++) begin
      int requester = (NODES == 1) ? 0 : 1;
      line_addr_t line = make_line(home, home % banks, 17, 80 + home);
      single_miss(requester, 2, line, CMD_RD_UNIQUE, 2 * hops(requester, home));
      issue(requester, 2, CMD_STORE, line);
      issue(requester, 2, CMD_LOAD, line);
      issue(requester, 2, CMD_STORE, line);
      issue(requester, 2, CMD_WB_DIRTY, line);
      wait_idle();
      if (wb_comps_done[slot_of(requester, 2)] != 1)
        tb_error($sformatf("line %h: WbDirty not completed", line));
      hit_after(requester, 2, 5, line, 0);
    end
  endtask

  // Different lines of one bank from every core at once
  static task automatic test_bank_multi();
    start_complex();
    for (int n = 0; n < NODES; n += 3) begin
      line_addr_t lines[$];
      clear_stats();
      for (int round = 0; round < 4; round++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          line_addr_t line = make_line((core + round) % NODES, 0, 20 + round, 96 + 8 * n + core);
          lines.push_back(line);
          issue(n, core, (core % 3 == 0) ? CMD_RD_UNIQUE : CMD_RD_SHARED, line);
        end
      end
      wait_idle();
      foreach (lines[i]) issue(n, i % NUM_CORES, CMD_LOAD, lines[i]);
      wait_idle();
      check_memory_reads(lines);
      if (total_fills() != lines.size())
        tb_error($sformatf("node %0d: %0d fills for %0d reads", n, total_fills(), lines.size()));
      $display("[%0d] node %0d: %0d reads of bank 0 from 8 cores done", cycle, n, lines.size());
    end
  endtask

  // Per-core pools that share no line between cores or nodes
  static function automatic void make_private_pools(int lines_per_core, int tag_base);
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int slot = slot_of(n, core);
        pool[slot].delete();
        for (int k = 0; k < lines_per_core; k++) begin
          int index = core * lines_per_core + k;
          pool[slot].push_back(
              make_line(k % NODES, (index / 61) % banks, index % 61, tag_base + n * NUM_CORES + core
              ));
        end
      end
    end
  endfunction

  static function automatic void random_mix(int slot, int rate);
    random_on[slot] = 1;
    random_rate[slot] = rate;
    weight[slot][ACT_RD_SHARED] = 30;
    weight[slot][ACT_RD_UNIQUE] = 20;
    weight[slot][ACT_UPGRADE] = 15;
    weight[slot][ACT_WB_DIRTY] = 15;
    weight[slot][ACT_EVICT_CLEAN] = 10;
    weight[slot][ACT_STORE] = 40;
    weight[slot][ACT_LOAD] = 40;
    weight[slot][ACT_DROP] = 0;
  endfunction

  static function automatic int requests_total();
    int total = 0;
    for (int slot = 0; slot < slots(); slot++) total += requests_sent[slot];
    return total;
  endfunction

  // Random stalls, then hold until nothing more goes in, then drain at full rate
  static task automatic backpressure_phases(int random_cycles, int drain_cycles);
    int last_requests;
    int quiet = 0;
    int held = 0;
    bp_phase = PHASE_RANDOM;
    $display("[%0d] backpressure: random stalls for %0d cycles", cycle, random_cycles);
    tick(random_cycles);
    bp_phase = PHASE_HOLD;
    last_requests = requests_total();
    while (quiet < 200 && held < 4000) begin
      tick();
      held++;
      if (requests_total() == last_requests) quiet++;
      else quiet = 0;
      last_requests = requests_total();
    end
    $display("[%0d] backpressure: held %0d cycles until the requests stopped", cycle, held);
    bp_phase = PHASE_FULL_RATE;
    progress_cycle = cycle;
    $display("[%0d] backpressure: draining at full rate for %0d cycles", cycle, drain_cycles);
    tick(drain_cycles);
  endtask

  static function automatic void stop_random();
    for (int slot = 0; slot < CORE_SLOTS; slot++) random_on[slot] = 0;
  endfunction

  static function automatic void report_random();
    int fills = total_fills();
    int stores = 0;
    longint unsigned span = cycle - stats_start;
    for (int slot = 0; slot < slots(); slot++) stores += stores_done[slot];
    $display("[%0d] random: %0d requests, %0d fills, %0d stores, %0d memory reads, %0d ring messages",
             cycle, requests_total(), fills, stores, memory_reads(), ring_messages());

    // Link utilization, as flits per cycle on each link direction
    if (RING_EN && NODES == MAX_NODES && span != 0) begin
      for (int n = 0; n < NODES; n++) begin
        $display("  node %0d out: clockwise %0d%%, counter-clockwise %0d%% of %0d cycles", n,
                 int'(longint'(link_flits[2*n]) * 100 / span),
                 int'(longint'(link_flits[2*n+1]) * 100 / span), span);
      end
    end
  endfunction

  static task automatic test_random();
    start_complex();
    make_private_pools(24, 256);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 30);
    clear_stats();
    backpressure_phases(LAYOUT ? 4000 : 2000, 2000);
    stop_random();
    wait_idle();
    report_random();
    if (total_fills() < 20 * slots())
      tb_error($sformatf("random traffic made little progress, %0d fills", total_fills()));
  endtask

  // Reset of the whole complex in mid-traffic, then a request in the first cycle it can go
  static task automatic test_reset();
    start_complex();
    make_private_pools(16, 512);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 40);
    bp_phase = PHASE_RANDOM;
    tick(1500);
    $display("[%0d] resetting every node in mid-traffic", cycle);
    watchdog_on = 0;
    stop_random();
    for (int slot = 0; slot < slots(); slot++) begin
      first_credit_cycle[slot]  = 0;
      first_request_cycle[slot] = 0;
    end
    reset_complex(6);
    bp_phase = PHASE_FULL_RATE;

    // Queue one read per port, so it leaves with the first credit
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        issue(n, core, CMD_RD_SHARED, make_line((n + core) % NODES, core % banks, 30, 1024 + core));
      end
    end
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
    wait_idle();
    for (int slot = 0; slot < slots(); slot++) begin
      if (first_credit_cycle[slot] != active_rise_cycle[slot])
        tb_error($sformatf(
                 "%s: first request credit %0d cycles after core_active rose",
                 slot_name(
                     slot
                 ),
                 first_credit_cycle[slot] - active_rise_cycle[slot]
                 ));
      if (first_request_cycle[slot] != first_credit_cycle[slot])
        tb_error($sformatf("%s: first request not sent in the cycle after its credit", slot_name(slot)
                 ));
    end
    $display("[%0d] every port took a request in its first cycle after the credit", cycle);

    // Traffic again after the reset
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 40);
    clear_stats();
    bp_phase = PHASE_RANDOM;
    tick(2000);
    stop_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    report_random();
    if (total_fills() < 10 * slots())
      tb_error($sformatf("little progress after the reset, %0d fills", total_fills()));
  endtask

  // Illegal opcodes complete with an error and leave the port usable
  static task automatic test_illegal_opcode();
    line_addr_t line = make_line(0, 0, 40, 1100);
    int slot = slot_of(0, 3);
    start_complex();
    for (int op = 5; op < 8; op++) begin
      cmd_q[slot].push_back('{kind: CMD_RAW, addr: line, raw_op: 3'(op)});
      expected_errors[slot]++;
    end
    wait_idle();
    if (error_fills[slot] != 3)
      tb_error($sformatf("%0d error completions for 3 illegal requests", error_fills[slot]));
    if (expected_errors[slot] != 0) tb_error("an illegal request was not completed with an error");
    single_miss(0, 3, line, CMD_RD_SHARED, 2 * hops(0, home_node(line)));
  endtask

  // Poison on RUSER and a memory read error reach the core
  static task automatic test_memory_errors();
    line_addr_t poisoned = make_line(NODES - 1, 0, 41, 1200);
    line_addr_t failing = make_line(NODES - 1, banks - 1, 42, 1200);
    int slot = slot_of(0, 6);
    start_complex();
    mem_poison[home_node(poisoned)][poisoned] = 2'b10;
    mem_read_error[failing] = 1;
    ref_model.poison_source(poisoned, 2'b10, "RUSER");
    ref_model.poison_source(failing, 2'b11, "memory read error");
    irq_expected = 1;
    issue(0, 6, CMD_RD_SHARED, poisoned);
    wait_idle();
    if (last_fill_poison[slot] != 2'b10 || last_fill_error[slot])
      tb_error($sformatf(
               "poisoned line filled with poison %b, error %0d",
               last_fill_poison[slot],
               last_fill_error[slot]
               ));
    expected_errors[slot] = 1;
    issue(0, 6, CMD_RD_SHARED, failing);
    wait_idle();
    if (last_fill_poison[slot] != 2'b11 || !last_fill_error[slot])
      tb_error($sformatf(
               "line with a read error filled with poison %b, error %0d",
               last_fill_poison[slot],
               last_fill_error[slot]
               ));
    if (expected_errors[slot] != 0) tb_error("memory read error did not reach the core");
  endtask

  // Take a line unique, store to it and write it back, then wait, so no core holds a victim
  static task automatic rewrite_line(int node, int core, line_addr_t line);
    issue(node, core, CMD_RD_UNIQUE, line);
    issue(node, core, CMD_LOAD, line);
    issue(node, core, CMD_STORE, line);
    issue(node, core, CMD_WB_DIRTY, line);
    wait_idle();
  endtask

  // Lines written back by the node since the last call, seen on the ring or at memory
  static function automatic void take_written_back(int node, int home, ref line_addr_t lines[$]);
    lines.delete();
    if (RING_EN && NODES == MAX_NODES && node != home) begin
      lines = wb_lines_sent;
      wb_lines_sent.delete();
    end else begin
      lines = mem_write_log[home];
      mem_write_log[home].delete();
    end
  endfunction

  // Dirty lines of one set, rewritten in random order, each victim read again as soon as it leaves
  static task automatic evict_and_reread(int node, int home, int rounds);
    line_addr_t lines[$];
    line_addr_t victims[$];
    int rereads = 0;
    for (int k = 0; k < WAYS + 8; k++) lines.push_back(make_line(home, 1 % banks, 43, 2048 + k));
    wb_lines_sent.delete();
    mem_write_log[home].delete();
    for (int round = 0; round < rounds; round++) begin
      lines.shuffle();
      foreach (lines[k]) begin
        rewrite_line(node, k % NUM_CORES, lines[k]);
        take_written_back(node, home, victims);
        if (victims.size() != 0) begin
          rewrite_line(node, (k + 3) % NUM_CORES, victims[0]);
          rereads++;
        end
      end
      $display("[%0d] round %0d: %0d dirty lines of one set rewritten, %0d victims read again",
               cycle, round, lines.size(), rereads);
    end
    if (rereads == 0) tb_error("no dirty line was written back");
  endtask

  // Dirty victims written back and read again at once, at a remote home
  static task automatic test_wb_reread();
    start_complex();
    clear_stats();
    evict_and_reread(0, NODES - 1, 2);
  endtask

  // The same with slow memory writes, so rereads pass writebacks
  static task automatic test_wb_reread_slow_memory();
    start_complex();
    clear_stats();
    mem_latency_min = 100;
    mem_latency_max = 300;
    bp_phase = PHASE_RANDOM;
    evict_and_reread(0, NODES - 1, 2);
  endtask

  // Unloaded hits, one at a time, to lines of every bank
  static task automatic test_hit_latency();
    int slot = slot_of(0, 0);
    line_addr_t lines[$];
    int worst = 0;
    int best = 1000;
    start_complex();
    for (int bank = 0; bank < banks; bank++) lines.push_back(make_line(0, bank, 50 + bank, 3000));
    foreach (lines[i]) begin
      issue(0, 1, CMD_RD_SHARED, lines[i]);
      issue(0, 1, CMD_EVICT_CLEAN, lines[i]);
    end
    wait_idle();
    tick(50);
    foreach (lines[i]) begin
      clear_stats();
      issue(0, 0, CMD_RD_SHARED, lines[i]);
      wait_idle();
      if (memory_reads() != 0) tb_error($sformatf("line %h missed", lines[i]));
      if (last_latency[slot] > worst) worst = last_latency[slot];
      if (last_latency[slot] < best) best = last_latency[slot];
      $display("[%0d] hit on line %h (bank %0d): first fill transfer %0d cycles after acceptance",
               cycle, lines[i], bank_of(lines[i], SIZE), last_latency[slot]);
      issue(0, 0, CMD_EVICT_CLEAN, lines[i]);
      wait_idle();
      tick(30);
    end
    $display("FIGURE %s %0d cycles", test_name, worst);
    $display("FIGURE %s_best %0d cycles", test_name, best);
    if (worst > HIT_LATENCY_TARGET)
      tb_error($sformatf("hit latency %0d cycles, target %0d", worst, HIT_LATENCY_TARGET));
  endtask

  // Lines homed here, spread evenly over the banks, one pool per core
  static function automatic void make_stream_pools(int lines_per_core, int tag_base);
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot = slot_of(0, core);
      pool[slot].delete();
      for (int k = 0; k < lines_per_core; k++)
      pool[slot].push_back(make_line(
                           0, k % banks, core * lines_per_core / banks + k / banks, tag_base + core));
    end
  endfunction

  static function automatic longint unsigned beats_total(bit writes);
    longint unsigned total = 0;
    for (int core = 0; core < NUM_CORES; core++)
    total += writes ? wdata_beats[slot_of(0, core)] : fill_beats[slot_of(0, core)];
    return total;
  endfunction

  static function automatic longint unsigned data_fills();
    longint unsigned total = 0;
    for (int core = 0; core < NUM_CORES; core++) total += longint'(fills_done[slot_of(0, core)]);
    return total;
  endfunction

  // Eight cores streaming hits, then a store stream beside it
  static task automatic test_stream();
    longint unsigned start_beats;
    longint unsigned read_beats;
    longint unsigned write_beats;
    longint unsigned start_slots;
    longint unsigned read_slots;
    longint unsigned store_slots;
    longint unsigned store_lines;
    int percent;
    start_complex();
    make_stream_pools(32, 4096);

    // Warm every line, then let the cores drop them
    for (int core = 0; core < NUM_CORES; core++) begin
      foreach (pool[slot_of(
          0, core
      )][k]) begin
        issue(0, core, CMD_RD_SHARED, pool[slot_of(0, core)][k]);
        issue(0, core, CMD_EVICT_CLEAN, pool[slot_of(0, core)][k]);
      end
    end
    wait_idle();
    tick(100);
    $display("[%0d] %0d lines warm", cycle, 32 * NUM_CORES);

    // Read stream, each line dropped silently once its fill is acknowledged
    clear_stats();
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot = slot_of(0, core);
      random_on[slot] = 1;
      random_rate[slot] = 100;
      weight[slot][ACT_RD_SHARED] = 1;
      drop_after_fill[slot] = 1;
      ack_delay_max[slot] = 0;
    end
    tick(500);
    start_beats = beats_total(0);
    start_slots = tag_slots;
    slot_kinds_start();
    tick(STREAM_CYCLES);
    read_beats = beats_total(0) - start_beats;
    read_slots = tag_slots - start_slots;
    slot_kinds_report("read", read_beats / longint'(BEATS_PER_LINE));
    stop_random();
    wait_idle();
    if (memory_reads() != 0) tb_error($sformatf("%0d misses in the hit stream", memory_reads()));
    percent = int'((read_beats * 100) / longint'(STREAM_CYCLES * NUM_CORES));
    $display("[%0d] read stream: %0d fill beats in %0d cycles", cycle, read_beats, STREAM_CYCLES);
    $display("FIGURE %s %0d %%", test_name, percent);
    $display("FIGURE %s_bytes %0d bytes/cycle", test_name,
             int'(read_beats * BEAT_BYTES / longint'(STREAM_CYCLES)));
    if (percent < STREAM_TARGET_PERCENT)
      tb_error(
          $sformatf(
          "read stream at %0d%% of the core bandwidth, target %0d%%", percent, STREAM_TARGET_PERCENT
          ));

    // Store stream beside it
    store_stream(NUM_CORES, STORE_STREAM_CYCLES, write_beats, store_slots, store_lines);
    $display("FIGURE %s_store %0d %%", test_name,
             int'((write_beats * 100) / longint'(STORE_STREAM_CYCLES * NUM_CORES)));
    $display("FIGURE %s_store_bytes %0d bytes/cycle", test_name,
             int'(write_beats * BEAT_BYTES / longint'(STORE_STREAM_CYCLES)));

    // Tag slots per line read, and per line taken unique, stored and written back
    $display("FIGURE %s_tag_slots %0.2f per line", test_name,
             real'(read_slots) * BEATS_PER_LINE / real'(read_beats));
    $display("FIGURE %s_store_tag_slots %0.2f per line", test_name,
             real'(store_slots) / real'(store_lines));
  endtask

  // RdUnique, store and WbDirty on each core's own lines, counting fill and write data beats
  static task automatic store_stream(int cores, int cycles, output longint unsigned beats,
                                     output longint unsigned tag_uses, output longint unsigned lines);
    longint unsigned start_beats;
    longint unsigned start_slots;
    longint unsigned start_fills;
    clear_stats();
    for (int core = 0; core < cores; core++) begin
      int slot = slot_of(0, core);
      random_on[slot] = 1;
      random_rate[slot] = 100;
      weight[slot][ACT_RD_SHARED] = 0;
      weight[slot][ACT_RD_UNIQUE] = 1;
      drop_after_fill[slot] = 0;
      store_after_fill[slot] = 1;
      wb_after_store[slot] = 1;
    end
    tick(500);
    start_beats = beats_total(0) + beats_total(1);
    start_slots = tag_slots;
    start_fills = data_fills();
    slot_kinds_start();
    tick(cycles);
    beats = beats_total(0) + beats_total(1) - start_beats;
    tag_uses = tag_slots - start_slots;
    lines = data_fills() - start_fills;
    slot_kinds_report("store", lines);
    stop_random();
    wait_idle();
  endtask

  // Store stream on fresh lines of the local home, every line checked
  static task automatic test_store_stream();
    int cores = NUM_CORES;
    int lines = 32;
    longint unsigned beats;
    longint unsigned tag_uses;
    longint unsigned stored;
    void'($value$plusargs("stream_cores=%d", cores));
    void'($value$plusargs("stream_lines=%d", lines));
    start_complex();
    make_stream_pools(lines, 5120);
    store_stream(cores, 3000, beats, tag_uses, stored);
    $display("[%0d] store stream on %0d cores and %0d lines each: %0d beats in 3000 cycles", cycle,
             cores, lines, beats);
    if (stored != 0)
      $display("[%0d] %0d lines stored with %0.2f tag slots each", cycle, stored,
               real'(tag_uses) / real'(stored));
  endtask

  // Dirty line at one node read by another, through a snoop of the owner
  static task automatic test_remote_dirty_read();
    line_addr_t line = make_line(2, 0, 44, 1300);
    start_complex();
    issue(1, 0, CMD_RD_UNIQUE, line);
    issue(1, 0, CMD_STORE, line);
    wait_idle();
    issue(3, 4, CMD_RD_SHARED, line);
    issue(3, 4, CMD_LOAD, line);
    wait_idle();
    issue(0, 7, CMD_RD_UNIQUE, line);
    issue(0, 7, CMD_STORE, line);
    wait_idle();
    issue(1, 0, CMD_RD_SHARED, line);
    issue(1, 0, CMD_LOAD, line);
    wait_idle();
    if (ring_snoops() == 0) tb_error("no snoop on the ring");
  endtask

  // Two cores of one node sharing a line, then one writing it
  static task automatic test_core_snoop();
    line_addr_t line = make_line(0, 0, 45, 1400);
    start_complex();
    issue(0, 0, CMD_RD_UNIQUE, line);
    issue(0, 0, CMD_STORE, line);
    wait_idle();
    issue(0, 1, CMD_RD_SHARED, line);
    issue(0, 1, CMD_LOAD, line);
    wait_idle();
    issue(0, 2, CMD_RD_SHARED, line);
    wait_idle();
    issue(0, 2, CMD_UPGRADE, line);
    issue(0, 2, CMD_STORE, line);
    wait_idle();
    issue(0, 0, CMD_RD_SHARED, line);
    issue(0, 0, CMD_LOAD, line);
    wait_idle();
  endtask

  // Upgrades of one line from two nodes, crossing on the ring
  static task automatic test_upgrade_cross();
    start_complex();
    // Each Upgrade needs its core's copy, which a SnpShared may otherwise drop
    snoop_keeps_shared[slot_of(1, 2)] = 1;
    snoop_keeps_shared[slot_of(3, 6)] = 1;
    for (int trial = 0; trial < 8; trial++) begin
      line_addr_t line = make_line(trial % NODES, trial % banks, 46, 1500 + trial);
      issue(1, 2, CMD_RD_SHARED, line);
      wait_idle();
      issue(3, 6, CMD_RD_SHARED, line);
      wait_idle();
      issue(1, 2, CMD_UPGRADE, line);
      issue(3, 6, CMD_UPGRADE, line);
      issue(1, 2, CMD_STORE, line);
      issue(3, 6, CMD_STORE, line);
      wait_idle();
      issue(0, 0, CMD_RD_SHARED, line);
      issue(0, 0, CMD_LOAD, line);
      wait_idle();
    end
  endtask

  // Every core of every node on two hot lines, so snoops meet fills, retries and writebacks
  static task automatic test_hot_lines();
    line_addr_t hot[$];
    start_complex();
    hot.push_back(make_line(1, 0, 47, 1600));
    hot.push_back(make_line(2, banks - 1, 48, 1600));
    for (int slot = 0; slot < slots(); slot++) begin
      pool[slot] = hot;
      random_mix(slot, 20);
      weight[slot][ACT_DROP] = 5;
    end
    clear_stats();
    backpressure_phases(3000, 2000);
    stop_random();
    wait_idle();
    report_random();
    if (total_fills() < 100)
      tb_error($sformatf("hot lines made little progress, %0d fills", total_fills()));
  endtask

  // A core writes back a line while a snoop for it is in flight and its credits are used up
  static task automatic test_core_wb_snoop();
    start_complex();
    for (int trial = 0; trial < 8; trial++) begin
      line_addr_t line = make_line(trial % NODES, trial % banks, 49, 1700 + trial);
      issue(0, 0, CMD_RD_UNIQUE, line);
      issue(0, 0, CMD_STORE, line);
      wait_idle();
      bp_phase = PHASE_HOLD;
      issue(0, 0, CMD_WB_DIRTY, line);
      issue(0, 1, CMD_RD_SHARED, line);
      issue(2, 3, CMD_RD_UNIQUE, line);
      tick(40 + 10 * trial);
      bp_phase = PHASE_FULL_RATE;
      progress_cycle = cycle;
      wait_idle();
      issue(2, 3, CMD_LOAD, line);
      wait_idle();
    end
  endtask

  // A clean victim still held by a core while another node takes the line to write it
  static task automatic test_clean_victim_core();
    line_addr_t victim = make_line(1, 0, 50, 1800);
    start_complex();

    // Keep both copies through the SnpShared that the second read sends to the first holder,
    // because the case needs the line in node 0's core and node 2's Upgrade needs its own copy
    snoop_keeps_shared[slot_of(0, 3)] = 1;
    snoop_keeps_shared[slot_of(2, 0)] = 1;
    issue(0, 3, CMD_RD_SHARED, victim);
    issue(2, 0, CMD_RD_SHARED, victim);
    wait_idle();
    for (int k = 0; k < WAYS + 4; k++) begin
      line_addr_t line = make_line(1, 0, 50, 1801 + k);
      issue(0, k % NUM_CORES == 3 ? 4 : k % NUM_CORES, CMD_RD_SHARED, line);
      if (k == WAYS / 2) begin
        issue(2, 0, CMD_UPGRADE, victim);
        issue(2, 0, CMD_STORE, victim);
      end
    end
    issue(0, 3, CMD_READ, victim);
    wait_idle();
    issue(0, 3, CMD_READ, victim);
    wait_idle();
  endtask

  // Line data that an I/O master writes, unique to the run
  static function automatic line_data_t io_pattern();
    line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      store_counter++;
      data[w*WORD_BITS+:WORD_BITS] = {8'h10, 8'(w), 8'h00, 40'(store_counter)};
    end
    return data;
  endfunction

  static function automatic void io_issue(int node, io_kind_e kind, int id, line_addr_t addr,
                                          byte_mask_t mask);
    io_cmd_q[node].push_back('{kind: kind, id: IO_ID_BITS'(id), addr: addr, data: io_pattern(),
                             mask: mask});
  endfunction

  // Full and partial I/O writes of lines no core holds, read back by the port and by a core
  static task automatic test_io_basic();
    int io_node = NODES - 1;
    line_addr_t full = make_line(0, 0, 52, 1900);
    line_addr_t partial = make_line(NODES - 1, banks - 1, 53, 1900);
    start_complex();
    io_issue(io_node, IO_WRITE, 1, full, '1);
    io_issue(io_node, IO_WRITE, 2, partial, 64'h0000_0000_ffff_00f0);
    wait_idle();
    io_issue(io_node, IO_READ, 3, full, '0);
    io_issue(io_node, IO_READ, 3, partial, '0);
    wait_idle();
    issue(0, 1, CMD_READ, full);
    issue(0, 1, CMD_READ, partial);
    wait_idle();
    if (io_writes_done[io_node] != 2 || io_reads_done[io_node] != 2)
      tb_error($sformatf(
               "%0d I/O writes and %0d reads completed of 2 each",
               io_writes_done[io_node],
               io_reads_done[io_node]
               ));
  endtask

  // Partial I/O write to a line that two other nodes share
  static task automatic test_io_partial_shared();
    line_addr_t line = make_line(2, 0, 54, 2000);
    start_complex();
    issue(1, 2, CMD_RD_SHARED, line);
    wait_idle();
    issue(2, 5, CMD_RD_SHARED, line);
    wait_idle();
    io_issue(3, IO_WRITE, 4, line, 64'h0000_0000_0000_ff00);
    wait_idle();
    issue(1, 2, CMD_READ, line);
    issue(2, 5, CMD_READ, line);
    wait_idle();
  endtask

  // Data then flag with one AXI ID, while another node holds the data line shared
  static task automatic test_io_posted_order();
    line_addr_t data_line = make_line(1, 0, 55, 2100);
    line_addr_t flag_line = make_line(2, banks - 1, 56, 2100);
    int polls = 0;
    start_complex();
    issue(1, 2, CMD_RD_SHARED, data_line);
    issue(1, 4, CMD_RD_SHARED, flag_line);
    wait_idle();
    io_issue(3, IO_WRITE, 5, data_line, '1);
    io_issue(3, IO_WRITE, 5, flag_line, '1);

    // Poll the flag until its new value shows, then read the data
    while (ref_model.io_pending_for(
        flag_line
    ) != 0 && polls < 500) begin
      issue(1, 4, CMD_READ, flag_line);
      wait_idle();
      polls++;
    end
    if (polls == 500) tb_error("the flag write never became visible");
    issue(1, 2, CMD_READ, data_line);
    wait_idle();
    $display("[%0d] flag seen after %0d polls, data read back", cycle, polls);
  endtask
endclass
