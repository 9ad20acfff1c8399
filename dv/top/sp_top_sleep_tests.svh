// Data RAM sleep tests

localparam int SLEEP_IDLE_RESET = 256;
localparam int GATE_IDLE_RESET = 8;
localparam int SLEEP_IDLE_SHORT = 4;
localparam int SLEEP_WINDOW = 1000;
localparam int SLEEP_WINDOW_LIMIT = 4 * SLEEP_WINDOW;
localparam int SLEEP_CORE = 2;
localparam int SLEEP_TAG = 27500;

// The bank may still finish the work of the last transfer for a few cycles after it, so the
// sleep bound is taken from the last transfer with this much added to the idle count
localparam int SLEEP_MARGIN = 8;

// Sleep input of every data RAM wrapper of node 0, per bank and way group
logic [MAX_BANKS-1:0][WAY_GROUPS-1:0] data_sleep;

for (genvar b = 0; b < MAX_BANKS; b++) begin : data_sleep_probe
  if (b < cfg_banks(SIZE)) begin : used
    for (genvar g = 0; g < WAY_GROUPS; g++) begin : group
      assign data_sleep[b][g] = nodes[0].dut.g_bank[b].u_bank.u_data.gen_group[g].u_ram.sleep;
    end
  end else begin : unused
    assign data_sleep[b] = '1;
  end
end

// Last transfer of node 0, last cycle with a data RAM awake per bank, and the first wake after a
// request once the test arms the watch
longint unsigned sleep_last_transfer;
longint unsigned sleep_last_awake[MAX_BANKS];
longint unsigned sleep_wake_cycle[MAX_BANKS];
longint unsigned sleep_request_cycle;
bit sleep_watch_wake;

function automatic bit node0_any_transfer();
  if (node0_transfer() || node_apb_psel[0]) return 1;
  if (nodes[0].east_out_valid || nodes[0].west_out_valid) return 1;
  return east_in[0].valid || west_in[0].valid;
endfunction

always @(posedge clk) begin
  if (node0_any_transfer()) sleep_last_transfer = cycle;
  if (sleep_watch_wake && sleep_request_cycle == 0 && nodes[0].core_req_valid != '0)
    sleep_request_cycle = cycle;
  for (int b = 0; b < banks; b++) begin
    if (data_sleep[b] !== '1) begin
      sleep_last_awake[b] = cycle;
      if (sleep_watch_wake && sleep_wake_cycle[b] == 0) sleep_wake_cycle[b] = cycle;
    end
  end
end

class sp_top_sleep_tests extends sp_top_enable_tests;
  static function automatic logic [31:0] gate_value(int sleep_idle, int gate_idle);
    import sp_node_regs_pkg::*;
    return (32'(sleep_idle) << SP_NODE_GATE_SLEEP_IDLE_SHIFT) & SP_NODE_GATE_SLEEP_IDLE_MASK |
        (32'(gate_idle) << SP_NODE_GATE_GATE_IDLE_SHIFT) & SP_NODE_GATE_GATE_IDLE_MASK;
  endfunction

  // Wait until node 0 has had no transfer for the whole window
  static task automatic idle_window();
    longint unsigned start = cycle;
    while (cycle - sleep_last_transfer < longint'(SLEEP_WINDOW)) begin
      if (cycle - start > longint'(SLEEP_WINDOW_LIMIT))
        fatal($sformatf(
              "node 0 still has transfers %0d cycles after its traffic ended", SLEEP_WINDOW_LIMIT
              ));
      tick();
    end
  endtask

  // Every data RAM of every bank asleep from at most bound cycles after the last transfer
  static function automatic void check_asleep(string name, int bound);
    longint idle = longint'(cycle - sleep_last_transfer);
    for (int b = 0; b < banks; b++) begin
      longint asleep_from = longint'(sleep_last_awake[b]) + 1 - longint'(sleep_last_transfer);
      if (data_sleep[b] !== '1) begin
        $display("[%0d] %s: bank %0d data RAM sleep %b after %0d idle cycles", cycle, name, b,
                 data_sleep[b], idle);
        tb_error($sformatf(
                 "%s: bank %0d data RAM sleep %b after %0d idle cycles, bound %0d",
                 name,
                 b,
                 data_sleep[b],
                 idle,
                 bound
                 ));
        continue;
      end
      if (asleep_from < 0) asleep_from = 0;
      $display("[%0d] %s: bank %0d data RAMs asleep from %0d idle cycles, bound %0d", cycle,
               name, b, asleep_from, bound);
      if (asleep_from > longint'(bound))
        tb_error($sformatf(
                 "%s: bank %0d data RAMs asleep from %0d idle cycles, bound %0d",
                 name,
                 b,
                 asleep_from,
                 bound
                 ));
    end
  endfunction

  // Read a line again from the same core, which must hit in the node with correct data
  static task automatic reread(string name, line_addr_t line);
    int slot = slot_of(0, SLEEP_CORE);
    int bank = bank_of(line, SIZE);
    int checked = ref_model.checked_fills;
    int latency;
    string wake;

    // Watch the bank wake from the request on
    clear_stats();
    for (int b = 0; b < MAX_BANKS; b++) sleep_wake_cycle[b] = 0;
    sleep_request_cycle = 0;
    sleep_watch_wake = 1;
    issue(0, SLEEP_CORE, CMD_RD_SHARED, line);
    issue(0, SLEEP_CORE, CMD_LOAD, line);
    wait_idle();
    sleep_watch_wake = 0;

    // Check the hit
    latency = last_latency[slot];
    if (memory_reads() != 0) tb_error($sformatf("%s: reread of line %h read memory", name, line));
    if (ring_messages() != 0)
      tb_error($sformatf(
               "%s: reread of line %h sent %0d ring messages", name, line, ring_messages()));
    if (fills_done[slot] != 1 || last_fill_kind[slot] != CORE_FILL_DATA)
      tb_error($sformatf(
               "%s: reread of line %h completed by %0d data fills", name, line, fills_done[slot]
               ));
    if (last_fill_poison[slot] != '0 || last_fill_error[slot] !== 1'b0)
      tb_error($sformatf(
               "%s: reread of line %h filled with poison %b, error %b",
               name,
               line,
               last_fill_poison[slot],
               last_fill_error[slot]
               ));
    if (ref_model.checked_fills != checked + 1)
      tb_error($sformatf(
               "%s: %0d fills of line %h checked against the reference model",
               name,
               ref_model.checked_fills - checked,
               line
               ));
    if (latency < 0 || latency > HIT_LATENCY_TARGET)
      tb_error($sformatf(
               "%s: hit on line %h took %0d cycles, target %0d",
               name,
               line,
               latency,
               HIT_LATENCY_TARGET
               ));

    // Report the wake against the request
    if (sleep_request_cycle == 0 || sleep_wake_cycle[bank] == 0)
      wake = "data RAMs not seen awake";
    else if (sleep_wake_cycle[bank] <= sleep_request_cycle)
      wake = "data RAMs awake before the request";
    else
      wake = $sformatf(
          "data RAMs awake at request cycle + %0d", sleep_wake_cycle[bank] - sleep_request_cycle
      );
    $display("[%0d] %s: hit on line %h (bank %0d, home %0d) in %0d cycles, %s", cycle, name,
             line, bank, home_node(line), latency, wake);
  endtask

  // Miss, idle, then hit, with the given test_enable and sleep idle count
  static task automatic sleep_case(string name, bit gates_open, int sleep_idle, int tag);
    import sp_node_regs_pkg::*;
    line_addr_t lines[$];
    int bound = sleep_idle + SLEEP_MARGIN;

    // Reset every node with test_enable set for this case
    watchdog_on = 0;
    node_rst = '1;
    tick();
    node_test_enable = gates_open ? '1 : '0;
    start_complex();
    $display("[%0d] %s: test_enable %0d, SLEEP_IDLE %0d, GATE_IDLE %0d", cycle, name, gates_open,
             sleep_idle, GATE_IDLE_RESET);

    // Check the reset counts, then write the case's own
    apb_expect(0, SP_NODE_GATE_OFFSET, gate_value(SLEEP_IDLE_RESET, GATE_IDLE_RESET), "GATE");
    if (sleep_idle != SLEEP_IDLE_RESET) begin
      logic [31:0] value = gate_value(sleep_idle, GATE_IDLE_RESET);
      apb_write(0, SP_NODE_GATE_OFFSET, value);
      apb_expect(0, SP_NODE_GATE_OFFSET, value, "GATE");
    end

    // Miss on bank 0, and on a remote home in the ring build
    lines.push_back(make_line(0, 0, 20, tag));
    if (RING_EN && NODES == MAX_NODES) lines.push_back(make_line(1, banks - 1, 21, tag + 1));
    foreach (lines[k])
      single_miss(0, SLEEP_CORE, lines[k], CMD_RD_SHARED, 2 * hops(0, home_node(lines[k])));
    foreach (lines[k]) issue(0, SLEEP_CORE, CMD_EVICT_CLEAN, lines[k]);
    wait_idle();

    // Let the node idle, then check every data RAM
    idle_window();
    $display("[%0d] %s: node 0 idle since cycle %0d", cycle, name, sleep_last_transfer);
    check_asleep(name, bound);

    // Read each line again
    foreach (lines[k]) reread(name, lines[k]);
  endtask

  static task automatic test_data_sleep();
    sleep_case("reset counts", 1'b0, SLEEP_IDLE_RESET, SLEEP_TAG);
    sleep_case("test_enable high", 1'b1, SLEEP_IDLE_RESET, SLEEP_TAG + 10);
    sleep_case("short sleep count", 1'b0, SLEEP_IDLE_SHORT, SLEEP_TAG + 20);
    node_test_enable = '0;
  endtask
endclass
