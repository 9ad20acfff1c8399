// Tests with every clock gate held open

localparam int ENABLE_LINES = 12;
localparam int ENABLE_CORES = 3;
localparam int ENABLE_SNOOP_DELAY = 20;
localparam int ENABLE_SHARED_CYCLES = 3000;
localparam int ENABLE_TAG = 26000;

// Data fill beats of 32 zero bytes with poison clear. Every word that memory or a store gives a
// line has a non-zero top byte and I/O writes random data, so such a beat is never a line's value.
int zero_fill_beats;
longint unsigned zero_fill_cycle;
int zero_fill_slot;

for (genvar n = 0; n < NODES; n++) begin : zero_fill_probe
  always @(posedge clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!node_rst[n] && nodes[n].core_fill_valid[core] === 1'b1 &&
          nodes[n].core_fill_kind[core] == CORE_FILL_DATA &&
          nodes[n].core_fill_poison[core] === 1'b0 && nodes[n].core_fill_data[core] == '0) begin
        if (zero_fill_beats == 0) begin
          zero_fill_cycle = cycle;
          zero_fill_slot  = slot_of(n, core);
        end
        zero_fill_beats++;
      end
    end
  end
end

class sp_top_enable_tests extends sp_top_cover_tests;
  // Raise test_enable on every node ahead of reset and keep it high to the end
  static task automatic start_gates_open();
    node_test_enable = '1;
    $display("[%0d] test_enable high on every node from reset", cycle);
    start_complex();
    snoop_setup();
  endtask

  static function automatic int dirty_snoop_answers();
    return ref_model.checked_snoop_data;
  endfunction

  static function automatic void check_zero_fills();
    string first = "";
    if (zero_fill_beats != 0)
      first = $sformatf(", the first at cycle %0d to %s", zero_fill_cycle, slot_name(
                        zero_fill_slot));
    $display("[%0d] %0d data fill beats of zero bytes with poison clear%s", cycle, zero_fill_beats,
             first);
    if (zero_fill_beats != 0)
      tb_error($sformatf("%0d data fill beats of zero bytes with poison clear%s", zero_fill_beats,
                         first));
  endfunction

  // Read every line from one more core, so the last owner is snooped and its value checked
  static task automatic read_back(line_addr_t lines[$], int node, int core);
    foreach (lines[k]) issue(node, core, CMD_READ, lines[k]);
    wait_idle();
  endtask

  // Cores 0 to 2 of each node on twelve lines of their own node, answering snoops 0 to 20 cycles
  // late and acknowledging fills at once
  static task automatic test_test_enable_shared();
    line_addr_t lines[MAX_NODES][$];
    int run_cycles;
    int fills;
    start_gates_open();

    // Give each node twelve lines with homes on every node, and favour stores so that most snoops
    // find the line dirty
    for (int n = 0; n < NODES; n++) begin
      for (int k = 0; k < ENABLE_LINES; k++)
      lines[n].push_back(make_line(k % NODES, k % banks, 40 + k, ENABLE_TAG + n));
      for (int core = 0; core < ENABLE_CORES; core++) begin
        int slot = slot_of(n, core);
        pool[slot] = lines[n];
        random_mix(slot, 60);
        weight[slot][ACT_UPGRADE] = 0;
        weight[slot][ACT_STORE] = 80;
        snoop_delay_max[slot] = ENABLE_SNOOP_DELAY;
        ack_delay_max[slot] = 0;
      end
    end
    clear_stats();

    // Run under random stalls, which is where the snoop delays apply. The standalone build has one
    // node instead of four, so it runs four times as long to meet as many dirty snoops.
    run_cycles = ENABLE_SHARED_CYCLES * MAX_NODES / NODES;
    bp_phase = PHASE_RANDOM;
    $display("[%0d] shared traffic on %0d lines per node for %0d cycles", cycle, ENABLE_LINES,
             run_cycles);
    tick(run_cycles);
    stop_random();
    bp_phase = PHASE_FULL_RATE;
    progress_cycle = cycle;
    wait_idle();

    // Read the lines back from core 3
    for (int n = 0; n < NODES; n++) read_back(lines[n], n, ENABLE_CORES);
    report_random();
    fills = total_fills();
    $display("[%0d] %0d fills and %0d dirty snoop answers checked with test_enable high", cycle,
             ref_model.checked_fills, dirty_snoop_answers());
    check_zero_fills();
    if (dirty_snoop_answers() < 20 * NODES)
      tb_error($sformatf("only %0d snoops answered with data", dirty_snoop_answers()));
    if (fills < 100 * NODES) tb_error($sformatf("shared traffic made little progress, %0d fills",
                                                fills));
  endtask

  // Random core and I/O traffic with remote misses, partial I/O writes and dirty victims, which
  // reach the home agent, I/O port, ring stop and miss trackers
  static task automatic test_test_enable_mixed();
    int set_home;
    int writes = 0;
    start_gates_open();

    // Bursts outside memory, FIXED and exclusive ones are logged as errors
    irq_expected = 1;

    // Share the I/O lines with every core, and add private lines on every home
    make_shared_pool(16, ENABLE_TAG + 100);
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int slot = slot_of(n, core);
        for (int k = 0; k < 6; k++)
        pool[slot].push_back(make_line(k % NODES, (core + k) % banks, 8 + k,
                                       ENABLE_TAG + 200 + slot));
      end
    end

    // Put three lines per core in one set of bank 0, 24 lines for 16 ways, so the node evicts
    // lines that its cores hold dirty
    for (int n = 0; n < NODES; n++) begin
      set_home = (n + 1) % NODES;
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int k = 0; k < 3; k++)
        pool[slot_of(n, core)].push_back(make_line(set_home, 0, 30, ENABLE_TAG + 300 + 32 * n +
                                                   3 * core + k));
      end
    end

    io_clear_stats();
    start_mixed_traffic(20, 40);
    backpressure_phases(1500, 1000);
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    progress_cycle = cycle;
    wait_idle();

    // Read every I/O line back from a core and from an I/O port
    foreach (io_pool[k]) begin
      issue(k % NODES, k % NUM_CORES, CMD_READ, io_pool[k]);
      io_read_line((k + 1) % NODES, k % 16, io_pool[k]);
    end
    wait_idle();
    report_random();
    report_io_random();
    for (int n = 0; n < NODES; n++) writes += mem_writes[n];
    $display("[%0d] %0d memory writes, %0d ring messages with test_enable high", cycle, writes,
             ring_messages());
    check_zero_fills();
    if (ref_model.checked_io_reads < 50)
      tb_error($sformatf("random I/O made little progress, %0d line reads checked",
                         ref_model.checked_io_reads));
    if (writes == 0) tb_error("no writeback reached memory");
    if (RING_EN && ring_messages() == 0) tb_error("no message on the ring");
    if (total_fills() < 20 * slots())
      tb_error($sformatf("random traffic made little progress, %0d fills", total_fills()));
  endtask
endclass
