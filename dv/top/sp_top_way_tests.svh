// Way group changes under miss traffic

localparam int WAY_POOL_SETS = 8;
localparam int WAY_TRAFFIC_RATE = 35;
localparam int WAY_WARM_CYCLES = 300;
localparam int WAY_TRAFFIC_AFTER_WRITE = 80;

// Nodes whose way sequence of the current round has ended
int way_nodes_done;

class sp_top_way_tests extends sp_top_home_race_tests;
  // Give each core one line in each of a few sets, so every set of a node holds twice the lines
  // of one way group and nearly every miss needs a victim
  static function automatic void make_way_pools(int tag_base);
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int slot = slot_of(n, core);
        pool[slot].delete();
        for (int set_index = 0; set_index < WAY_POOL_SETS; set_index++)
        pool[slot].push_back(make_line(set_index % NODES, set_index % banks, 40 + set_index,
                                       tag_base + n * NUM_CORES + core));
      end
    end
  endfunction

  static function automatic int requests_open();
    int total = 0;
    for (int slot = 0; slot < slots(); slot++) total += outstanding[slot];
    return total;
  endfunction

  // Write WAY_ENABLE on every node together, each node's sequence in a process of its own
  static task automatic start_group_change(int groups);
    way_nodes_done = 0;
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        begin
          set_way_groups(node, groups, 1);
          way_nodes_done++;
        end
      join_none
    end
  endtask

  static task automatic wait_group_change(int groups, longint unsigned start);
    while (way_nodes_done < NODES) begin
      if (cycle - start > longint'(POWER_WAIT_LIMIT))
        fatal($sformatf("way sequences to %h still running after %0d cycles", groups,
                        POWER_WAIT_LIMIT));
      tick();
    end
  endtask

  // Stop the cores while the old group is being flushed. The requests still in flight then reach
  // the banks while no group is open, and only the opening of the new group lets them go on.
  static task automatic change_groups_under_traffic(int groups);
    longint unsigned start;
    int sent;
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, WAY_TRAFFIC_RATE);
    tick(WAY_WARM_CYCLES);

    // Write every node and let the cores run a little longer
    start = cycle;
    sent = requests_total();
    start_group_change(groups);
    tick(WAY_TRAFFIC_AFTER_WRITE);
    stop_random();
    sent = requests_total() - sent;
    $display("[%0d] WAY_ENABLE %h written, %0d requests sent since the write, %0d open", cycle,
             groups, sent, requests_open());
    if (sent == 0) tb_error($sformatf("no request sent during the change to %h", groups));

    // Wait for every sequence, then for every request
    wait_group_change(groups, start);
    $display("[%0d] every node on groups %h after %0d cycles, %0d requests still open", cycle,
             groups, cycle - start, requests_open());
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    $display("[%0d] every request of the change to %h completed", cycle, groups);
    bp_phase = PHASE_RANDOM;
  endtask

  // WAY_ENABLE moved between disjoint single groups, each change under misses, stores and WbDirty
  static task automatic test_way_disjoint();
    int masks[$] = '{'h1, 'h8, 'h2};
    start_complex();

    // Start with group 2 alone, before any traffic
    start_group_change('h4);
    wait_group_change('h4, cycle);
    make_way_pools(7000);
    bp_phase = PHASE_RANDOM;
    clear_stats();
    foreach (masks[round]) change_groups_under_traffic(masks[round]);

    // Read every line back from a core of another node, or another core of this one
    bp_phase = PHASE_FULL_RATE;
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        line_addr_t lines[$];
        lines = pool[slot_of(n, core)];
        foreach (lines[k]) issue((n + 1) % NODES, (core + 1) % NUM_CORES, CMD_READ, lines[k]);
      end
    end
    wait_idle();
    report_random();
  endtask
endclass
