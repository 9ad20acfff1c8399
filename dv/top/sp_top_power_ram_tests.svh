// RAM shutdown tests

// Watch every RAM model for accesses, shutdown and the rows written since shutdown
bind sp_ram_sp sp_top_ram_watch #(
    .DEPTH(DEPTH)
) u_watch (
    .clk      (clk),
    .read     (en && !we),
    .write    (en && we),
    .write_row(addr),
    .shutdown (shutdown)
);
bind sp_ram_1r1w sp_top_ram_watch #(
    .DEPTH(DEPTH)
) u_watch (
    .clk      (clk),
    .read     (ren),
    .write    (wen),
    .write_row(waddr),
    .shutdown (shutdown)
);

localparam int OFF_WATCH_CYCLES = 3000;

class sp_top_power_ram_tests extends sp_top_power_tests;
  static function automatic bit node_ram(int id, int node);
    return name_has(sp_top_ram_watch_pkg::watch_name[id], $sformatf("nodes[%0d].", node));
  endfunction

  // Select by the unit instances of each power domain in sp_node. The cache agent is split between
  // the domains, so a RAM placed in it must first be given to one of them here.
  static function automatic bit cache_ram(int id, int node);
    string name = sp_top_ram_watch_pkg::watch_name[id];
    return node_ram(id, node) && (name_has(name, ".u_core_ports.") ||
                                  name_has(name, ".u_bank.") ||
                                  name_has(name, ".u_wb_buffer.") ||
                                  name_has(name, ".u_snoop_handler.") ||
                                  name_has(name, ".u_coherence_engine."));
  endfunction

  static function automatic bit always_on_ram(int id, int node);
    string name = sp_top_ram_watch_pkg::watch_name[id];
    return node_ram(id, node) && (name_has(name, ".u_ring_stop.") ||
                                  name_has(name, ".u_router.") ||
                                  name_has(name, ".u_home.") ||
                                  name_has(name, ".u_mem_port.") ||
                                  name_has(name, ".u_io_port.") ||
                                  name_has(name, ".u_regs.") ||
                                  name_has(name, ".u_power.") ||
                                  name_has(name, ".u_snoop_responder."));
  endfunction

  // Fail on a RAM of the node that belongs to neither domain, or to both
  static function automatic void check_ram_domains(int node);
    foreach (sp_top_ram_watch_pkg::watch_name[id])
    if (node_ram(id, node) && cache_ram(id, node) == always_on_ram(id, node))
      tb_error($sformatf("%s is in %s power domain", sp_top_ram_watch_pkg::watch_name[id],
                         pick(cache_ram(id, node), "more than one", "no known")));
  endfunction

  // The reset walker writes the tag, directory and replacement RAMs of the tag pipeline
  static function automatic bit walked_ram(int id, int node);
    return cache_ram(id, node) && name_has(sp_top_ram_watch_pkg::watch_name[id], ".u_array.");
  endfunction

  static function automatic int count_rams(int node, bit walked);
    int total = 0;
    foreach (sp_top_ram_watch_pkg::watch_name[id])
    if (walked ? walked_ram(id, node) : cache_ram(id, node)) total++;
    return total;
  endfunction

  static function automatic bit tags_written(int node);
    foreach (sp_top_ram_watch_pkg::watch_name[id])
    if (walked_ram(id, node) &&
        sp_top_ram_watch_pkg::watch_rows_written[id] != sp_top_ram_watch_pkg::watch_depth[id])
      return 0;
    return 1;
  endfunction

  // Every cache RAM of the node must be shut down and untouched since the snapshot
  static function automatic int check_rams_off(int node, longint unsigned accesses[$], string when);
    int faults = 0;
    foreach (sp_top_ram_watch_pkg::watch_name[id]) begin
      if (!cache_ram(id, node)) continue;
      if (!sp_top_ram_watch_pkg::watch_shutdown[id] ||
          sp_top_ram_watch_pkg::watch_accesses[id] != accesses[id]) begin
        if (faults == 0)
          tb_error($sformatf("%s: %s %s, %0d accesses with the cache off", when,
                             sp_top_ram_watch_pkg::watch_name[id],
                             pick(sp_top_ram_watch_pkg::watch_shutdown[id], "shut down",
                                  "not shut down"),
                             sp_top_ram_watch_pkg::watch_accesses[id] - accesses[id]));
        faults++;
      end
    end
    return faults;
  endfunction

  // Cache off in mid-traffic with every RAM shut down, then every tag walked before any request
  static task automatic test_cache_off_rams();
    import sp_node_regs_pkg::*;
    int node = 0;
    int waited;
    int faults;
    int cache_rams;
    int walked_rams;
    longint unsigned accesses[$];
    longint unsigned on_start;
    bit active_early;

    start_complex();
    check_ram_domains(node);
    cache_rams = count_rams(node, 0);
    walked_rams = count_rams(node, 1);
    $display("[%0d] node %0d: %0d RAMs in the cache domain, %0d of them walked at cache on", cycle,
             node, cache_rams, walked_rams);
    if (cache_rams == 0 || walked_rams == 0) fatal("no RAM of the cache domain found to watch");

    // Traffic on every node and I/O to this node's memory, with dirty lines here
    make_private_pools(16, 6000);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 25);
    make_io_pool(node, 16, 6100);
    start_io_traffic(30);
    tick(1500);
    make_dirty_lines(node, 63, 6200);
    wait_commands();
    tick(100);

    // Turn the cache off and watch its RAMs while the rest of the complex runs
    $display("[%0d] turning node %0d's cache off in mid-traffic", cycle, node);
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, waited);
    wait_cache_state(node, 1, 0);
    accesses = sp_top_ram_watch_pkg::watch_accesses;
    faults = check_rams_off(node, accesses, "cache just off");
    for (int i = 0; i < OFF_WATCH_CYCLES && faults == 0; i++) begin
      tick();
      faults = check_rams_off(node, accesses, $sformatf("%0d cycles after cache off", i + 1));
    end
    $display("[%0d] node %0d off for %0d cycles: %0d RAMs shut down, %0d accessed or awake", cycle,
             node, OFF_WATCH_CYCLES, cache_rams, faults);

    // Back on, with a request waiting at every port
    queue_first_reads(node, 60, 6300);
    on_start = cycle;
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    active_early = 0;
    while (!node_active(node)) begin
      if (cycle - on_start > longint'(ACTIVE_TIMEOUT))
        fatal($sformatf("node %0d: core_active still low %0d cycles after cache on", node,
                        ACTIVE_TIMEOUT));
      tick();
      for (int core = 0; core < NUM_CORES; core++)
      if (core_active_seen[slot_of(node, core)] && !tags_written(node)) active_early = 1;
    end
    if (active_early) tb_error("core_active rose before every tag, directory and LRU row was written");
    if (!tags_written(node)) tb_error("a walked RAM has rows left unwritten after cache on");
    foreach (sp_top_ram_watch_pkg::watch_name[id])
    if (walked_ram(id, node) && sp_top_ram_watch_pkg::watch_early_reads[id] != 0)
      tb_error($sformatf("%s read %0d times before its walk ended",
                         sp_top_ram_watch_pkg::watch_name[id],
                         sp_top_ram_watch_pkg::watch_early_reads[id]));
    $display("[%0d] node %0d active %0d cycles after cache on, every walked RAM written first",
             cycle, node, cycle - on_start);
    wait_cache_state(node, 0, 'hF);
    wait_commands();
    tick(50);
    check_first_reads(node);

    // Run on, then drain and read every I/O line back
    for (int core = 0; core < NUM_CORES; core++) random_mix(slot_of(node, core), 25);
    tick(1500);
    stop_random();
    stop_io_random();
    wait_idle();
    foreach (io_pool[k]) begin
      issue(node, k % NUM_CORES, CMD_READ, io_pool[k]);
      io_read_line((k + 1) % NODES, k % 16, io_pool[k]);
    end
    wait_idle();
    report_random();
  endtask
endclass
