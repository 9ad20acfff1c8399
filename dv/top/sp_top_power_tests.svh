// Power manager tests

localparam int GATE_FIGURE_CYCLES = 32;
localparam int WAKE_TARGET = 2;
localparam int SOC_ANSWER_TIMEOUT = 64;

// Bank clock gate enables and the last cycle with core port traffic, per node
logic [MAX_BANKS-1:0] bank_gate_open[NODES];
longint unsigned gate_close_cycle[NODES][MAX_BANKS];
longint unsigned last_port_cycle[NODES];

for (genvar n = 0; n < NODES; n++) begin : gate_probe
  for (genvar b = 0; b < MAX_BANKS; b++) begin : bank
    if (b < cfg_banks(SIZE)) begin : used
      assign bank_gate_open[n][b] = nodes[n].dut.g_bank[b].u_bank.gate_enable;
    end else begin : unused
      assign bank_gate_open[n][b] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (nodes[n].core_req_valid != '0 || nodes[n].core_rsp_valid != '0 ||
        nodes[n].core_wdata_valid != '0)
      last_port_cycle[n] <= cycle;
  end
end

logic [MAX_BANKS-1:0] bank_gate_was_open[NODES];

always @(posedge clk) begin
  for (int n = 0; n < NODES; n++) begin
    for (int b = 0; b < banks; b++) begin
      if (bank_gate_was_open[n][b] && !bank_gate_open[n][b]) gate_close_cycle[n][b] = cycle;
    end
    bank_gate_was_open[n] = bank_gate_open[n];
  end
end

// SoC power controller model, one request at a time per node
int soc_accepts[NODES];
int soc_denies[NODES];
longint unsigned soc_answer_cycle[NODES];

initial begin
  node_power_req_valid = '0;
  node_power_req_on = '0;
end

// The answers are registers with a synchronous reset, so they are checked from the second edge
int reset_edges[NODES];

always @(posedge clk) begin
  for (int n = 0; n < NODES; n++) begin
    if (node_rst[n]) begin
      if (reset_edges[n] >= 1 && (node_power_accept[n] || node_power_deny[n]))
        tb_error($sformatf("node %0d: SoC answer during reset", n));
      reset_edges[n]++;
      continue;
    end
    reset_edges[n] = 0;
    if (node_power_accept[n] && node_power_deny[n])
      tb_error($sformatf("node %0d: power_accept and power_deny in one cycle", n));
    if (node_power_accept[n]) soc_accepts[n]++;
    if (node_power_deny[n]) soc_denies[n]++;
    if (node_power_accept[n] || node_power_deny[n]) soc_answer_cycle[n] = cycle;
  end
end

// Power register fields that the tests decode
localparam int CACHE_ON = 0;
localparam int CACHE_FLUSHING = 1;
localparam int CACHE_OFF_STATE = 2;
localparam int CACHE_WAKING = 3;
localparam int STEP_FLUSH = 2;
localparam int POWER_IRQ_BIT = 7;
localparam int POWER_WAIT_LIMIT = 40000;

typedef struct {
  int state;
  bit busy;
  int groups;
  int step;
} power_status_t;

// SoC request with the answer and its delay checked
int soc_delay;

class sp_top_power_tests extends sp_top_error_tests;
  // Raise a request, wait for its answer and lower it in the cycle after
  static task automatic soc_request(int node, bit on, output bit accepted, output int answer_delay);
    longint unsigned start;
    int accepts = soc_accepts[node];
    int denies = soc_denies[node];
    @(negedge clk);
    node_power_req_valid[node] = 1'b1;
    node_power_req_on[node] = on;
    start = cycle;
    while (soc_accepts[node] == accepts && soc_denies[node] == denies) begin
      if (cycle - start > longint'(SOC_ANSWER_TIMEOUT))
        fatal($sformatf("node %0d: no answer to a SoC request %s", node, pick(on, "on", "off")));
      @(negedge clk);
    end
    answer_delay = int'(soc_answer_cycle[node] - start);
    node_power_req_valid[node] = 1'b0;
    accepted = soc_accepts[node] != accepts;
    tick(2);
    if (soc_accepts[node] + soc_denies[node] != accepts + denies + 1)
      tb_error($sformatf("node %0d: %0d answers to one SoC request", node,
                         soc_accepts[node] + soc_denies[node] - accepts - denies));
    $display("[%0d] node %0d: SoC request %s %s after %0d cycles", cycle, node, pick(on, "on", "off"
             ), pick(accepted, "accepted", "denied"), answer_delay);
  endtask

  static task automatic apb_read(int node, int unsigned offset, output logic [31:0] data);
    bit error;
    apb_transfer(node, 1'b0, offset, '0, data, error);
    if (error) tb_error($sformatf("node %0d: PSLVERR on a read of offset %h", node, offset));
  endtask

  // Idle count of every bank gate through the GATE register
  static task automatic set_gate_idle(int node, int idle);
    import sp_node_regs_pkg::*;
    logic [31:0] value;
    apb_read(node, SP_NODE_GATE_OFFSET, value);
    value = (value & ~SP_NODE_GATE_GATE_IDLE_MASK) | (32'(idle) << SP_NODE_GATE_GATE_IDLE_SHIFT);
    apb_write(node, SP_NODE_GATE_OFFSET, value);
    apb_expect(node, SP_NODE_GATE_OFFSET, value, "GATE");
  endtask

  // Wait until every bank gate of a node has closed
  static task automatic wait_gates_closed(int node, int limit);
    for (int i = 0; i < limit; i++) begin
      if ((bank_gate_open[node] & ((MAX_BANKS'(1) << banks) - 1)) == '0) return;
      tick();
    end
    tb_error($sformatf("node %0d: bank gates %b still open %0d cycles on", node, bank_gate_open[node],
                       limit));
  endtask

  // Cycles from the last core port transfer to the close of one bank's gate, after one hit. The
  // core drops the line silently, so the fill acknowledgment is the bank's last event.
  static task automatic gate_delay(int node, int bank, int tag, output int delay);
    line_addr_t line = make_line(node, bank, 60 + bank, tag);
    issue(node, 1, CMD_RD_SHARED, line);
    issue(node, 1, CMD_EVICT_CLEAN, line);
    wait_idle();
    tick(300);
    wait_gates_closed(node, 1);
    issue(node, 2, CMD_RD_SHARED, line);
    issue(node, 2, CMD_DROP, line);
    wait_idle();
    tick(300);
    if (gate_close_cycle[node][bank] < last_port_cycle[node])
      tb_error($sformatf("node %0d bank %0d: gate never closed after the hit", node, bank));
    delay = int'(gate_close_cycle[node][bank] - last_port_cycle[node]);
  endtask

  // One hit on a warm line of a bank whose gate is open or closed, returning its latency
  static task automatic hit_with_gate(int node, int bank, int tag, bit closed, output int latency);
    line_addr_t line = make_line(node, bank, 90 + bank, tag);
    int slot = slot_of(node, 0);
    issue(node, 1, CMD_RD_SHARED, line);
    issue(node, 1, CMD_EVICT_CLEAN, line);
    wait_idle();
    if (closed) wait_gates_closed(node, 400);
    else tick(12);
    if (bank_gate_open[node][bank] == closed)
      tb_error($sformatf("node %0d bank %0d: gate %s before the hit", node, bank, pick(
                         bank_gate_open[node][bank], "open", "closed")));
    issue(node, 0, CMD_RD_SHARED, line);
    issue(node, 0, CMD_EVICT_CLEAN, line);
    wait_idle();
    latency = last_latency[slot];
  endtask

  // Idle counts written through APB reach every bank gate
  static task automatic test_gate_idle();
    int idle_counts[$] = '{8, 0, 1, 4, 30, 200};
    int open_latency;
    int closed_latency;
    int closed_banks;
    start_complex();
    for (int n = 0; n < NODES; n++) begin
      int node_offset = -1000;
      foreach (idle_counts[k]) begin
        if (k != 0) set_gate_idle(n, idle_counts[k]);
        for (int b = 0; b < banks; b++) begin
          int delay;
          gate_delay(n, b, 3500 + 16 * k + b, delay);
          $display("[%0d] node %0d bank %0d: idle count %0d, gate closed %0d cycles after the last transfer",
                   cycle, n, b, idle_counts[k], delay);
          if (node_offset == -1000) node_offset = delay - idle_counts[k];
          else if (delay - idle_counts[k] != node_offset)
            tb_error($sformatf(
                     "node %0d bank %0d: gate closed %0d cycles after the last transfer at idle count %0d, expected %0d",
                     n, b, delay, idle_counts[k], idle_counts[k] + node_offset));
        end
      end
      if (node_offset < 0 || node_offset > 4)
        tb_error($sformatf("node %0d: gates close %0d cycles after the idle count", n, node_offset));
    end

    // Gates closed within the figure's idle window at the default count
    for (int n = 0; n < NODES; n++) set_gate_idle(n, 8);
    for (int n = 0; n < NODES; n++) begin
      for (int b = 0; b < banks; b++) begin
        issue(n, b % NUM_CORES, CMD_RD_SHARED, make_line(n, b, 70 + b, 3600 + n));
        issue(n, b % NUM_CORES, CMD_DROP, make_line(n, b, 70 + b, 3600 + n));
      end
    end
    wait_idle();
    tick(GATE_FIGURE_CYCLES);
    closed_banks = 0;
    for (int n = 0; n < NODES; n++) closed_banks += banks - $countones(bank_gate_open[n]);
    $display("FIGURE %s_closed %0d %% of bank gates closed %0d cycles after the last transfer",
             test_name, closed_banks * 100 / (NODES * banks), GATE_FIGURE_CYCLES);
    if (closed_banks != NODES * banks)
      tb_error($sformatf("%0d of %0d bank gates closed within %0d idle cycles", closed_banks,
                         NODES * banks, GATE_FIGURE_CYCLES));

    // Waking a closed gate adds at most two cycles to a hit
    set_gate_idle(0, 255);
    hit_with_gate(0, banks - 1, 3700, 0, open_latency);
    set_gate_idle(0, 2);
    hit_with_gate(0, banks - 1, 3701, 1, closed_latency);
    $display("[%0d] hit latency %0d cycles with the gate open, %0d with it closed", cycle,
             open_latency, closed_latency);
    $display("FIGURE %s_wake %0d cycles", test_name, closed_latency - open_latency);
    if (closed_latency - open_latency > WAKE_TARGET)
      tb_error($sformatf("waking the bank gate added %0d cycles to a hit, target %0d",
                         closed_latency - open_latency, WAKE_TARGET));
  endtask

  static function automatic power_status_t decode_status(logic [31:0] value);
    power_status_t status;
    status.state = int'(value[1:0]);
    status.busy = value[2];
    status.groups = int'(value[7:4]);
    status.step = int'(value[11:8]);
    return status;
  endfunction

  static function automatic string status_text(power_status_t status);
    return $sformatf("state %0d, busy %0d, groups %h, step %0d", status.state, status.busy,
                     status.groups, status.step);
  endfunction

  // One APB transfer that may wait for a power sequence, returning its wait states
  static task automatic apb_long_transfer(int node, bit is_write, int unsigned offset, logic [31:0] wdata,
                                          output logic [31:0] rdata, output int wait_states);
    bit error;
    apb_timed_transfer(node, is_write, offset, wdata, rdata, error, wait_states);
    if (error) tb_error($sformatf("node %0d: PSLVERR at offset %h", node, offset));
  endtask

  static task automatic power_write(int node, int unsigned offset, logic [31:0] data,
                                    output int waited);
    logic [31:0] unused;
    apb_long_transfer(node, 1'b1, offset, data, unused, waited);
  endtask

  static task automatic read_status(int node, output power_status_t status);
    import sp_node_regs_pkg::*;
    logic [31:0] value;
    apb_read(node, SP_NODE_POWER_STATUS_OFFSET, value);
    status = decode_status(value);
  endtask

  // Poll POWER_STATUS until no sequence runs
  static task automatic wait_power_idle(int node, output power_status_t status);
    longint unsigned start = cycle;
    forever begin
      read_status(node, status);
      if (!status.busy) return;
      if (cycle - start > longint'(POWER_WAIT_LIMIT))
        fatal($sformatf("node %0d: power sequence still running after %0d cycles, %s", node,
                        POWER_WAIT_LIMIT, status_text(status)));
      tick(8);
    end
  endtask

  static task automatic expect_status(int node, int state, int groups, string what);
    power_status_t status;
    read_status(node, status);
    if (status.state != state || status.busy || status.groups != groups || status.step != 0)
      tb_error($sformatf("node %0d %s: POWER_STATUS %s, expected state %0d, groups %h, idle", node,
                         what, status_text(status), state, groups));
  endtask

  static task automatic expect_running(int node, int state, string what);
    power_status_t status;
    read_status(node, status);
    if (status.state != state || !status.busy || status.step == 0)
      tb_error($sformatf("node %0d %s: POWER_STATUS %s, expected state %0d with a step running",
                         node, what, status_text(status), state));
  endtask

  // The power event bit of IRQ_STATUS, cleared once it is read set
  static task automatic expect_power_event(int node, bit expected, string what);
    import sp_node_regs_pkg::*;
    logic [31:0] value;
    apb_read(node, SP_NODE_IRQ_STATUS_OFFSET, value);
    if (value[POWER_IRQ_BIT] != expected)
      tb_error($sformatf("node %0d %s: IRQ_STATUS.POWER %0d, expected %0d", node, what,
                         value[POWER_IRQ_BIT], expected));
    if (value[POWER_IRQ_BIT]) apb_write(node, SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << POWER_IRQ_BIT);
  endtask

  // Write WAY_ENABLE, wait for the sequence and check the groups that remain
  static task automatic set_way_groups(int node, int groups, bit sequence_expected);
    import sp_node_regs_pkg::*;
    power_status_t status;
    int waited;
    power_write(node, SP_NODE_WAY_ENABLE_OFFSET, 32'(groups), waited);
    wait_power_idle(node, status);
    $display("[%0d] node %0d: WAY_ENABLE %h, %s", cycle, node, groups, status_text(status));
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 32'(groups), "WAY_ENABLE");
    expect_status(node, CACHE_ON, groups, "after the way sequence");
    expect_power_event(node, sequence_expected, "after a WAY_ENABLE write");
  endtask

  static function automatic bit node_active(int node);
    for (int core = 0; core < NUM_CORES; core++)
    if (!core_active_seen[slot_of(node, core)]) return 0;
    return 1;
  endfunction

  static function automatic bit node_inactive(int node);
    for (int core = 0; core < NUM_CORES; core++)
    if (core_active_seen[slot_of(node, core)]) return 0;
    return 1;
  endfunction

  // Wait for a cache-off or cache-on sequence to finish and check the state it left
  static task automatic wait_cache_state(int node, bit off, int groups);
    power_status_t status;
    wait_power_idle(node, status);
    $display("[%0d] node %0d: cache %s, %s", cycle, node, pick(off, "off", "on"), status_text(status
             ));
    expect_status(node, off ? CACHE_OFF_STATE : CACHE_ON, off ? 0 : groups, pick(off,
                  "with the cache off", "with the cache on"));
    expect_power_event(node, 1, pick(off, "after cache off", "after cache on"));
    if (off && !node_inactive(node)) tb_error($sformatf("node %0d: core_active high with the cache off",
                                                        node));
  endtask

  // Wait until a node's core ports are active again after cache on
  static task automatic wait_node_active(int node);
    for (int i = 0; i < ACTIVE_TIMEOUT; i++) begin
      if (node_active(node)) return;
      tick();
    end
    fatal($sformatf("node %0d: core_active still low %0d cycles after cache on", node,
                    ACTIVE_TIMEOUT));
  endtask

  // A register write whose first access cycle is the first cycle of a SoC request
  static task automatic write_meets_request(int node, int unsigned offset, logic [31:0] data, bit on,
                                            output bit accepted, output int answer_delay,
                                            output int write_waits);
    longint unsigned start;
    int accepts = soc_accepts[node];
    int denies = soc_denies[node];
    bit answered = 0;
    bit written = 0;
    write_waits = 0;
    @(negedge clk);
    node_apb_psel[node] = 1'b1;
    node_apb_penable[node] = 1'b0;
    node_apb_pwrite[node] = 1'b1;
    node_apb_paddr[node] = APB_ADDR_BITS'(offset);
    node_apb_pwdata[node] = data;
    @(negedge clk);
    node_apb_penable[node] = 1'b1;
    node_power_req_valid[node] = 1'b1;
    node_power_req_on[node] = on;
    start = cycle;
    while (!answered || !written) begin
      @(negedge clk);
      if (!written) begin
        if (node_apb_pready[node] === 1'b1) begin
          if (node_apb_pslverr[node]) tb_error($sformatf("node %0d: PSLVERR on a power write", node));
          written = 1;
        end else begin
          write_waits++;
        end
      end else begin
        node_apb_psel[node] = 1'b0;
        node_apb_penable[node] = 1'b0;
      end
      if (!answered && soc_accepts[node] + soc_denies[node] != accepts + denies) begin
        answered = 1;
        node_power_req_valid[node] = 1'b0;
      end
      if (cycle - start > longint'(POWER_WAIT_LIMIT))
        fatal($sformatf("node %0d: write and SoC request still open", node));
    end
    @(negedge clk);
    node_apb_psel[node] = 1'b0;
    node_apb_penable[node] = 1'b0;
    accepted = soc_accepts[node] != accepts;
    answer_delay = int'(soc_answer_cycle[node] - start);
    tick(2);
    if (soc_accepts[node] + soc_denies[node] != accepts + denies + 1)
      tb_error($sformatf("node %0d: %0d answers to one SoC request", node,
                         soc_accepts[node] + soc_denies[node] - accepts - denies));
    $display("[%0d] node %0d: write of %h to offset %h with a SoC request %s: %s after %0d cycles",
             cycle, node, data, offset, pick(on, "on", "off"), pick(accepted, "accepted", "denied"),
             answer_delay);
  endtask

  static task automatic expect_soc(int node, bit on, bit accept, string why);
    bit accepted;
    int delay;
    soc_request(node, on, accepted, delay);
    if (accepted != accept)
      tb_error($sformatf("node %0d: SoC request %s %s, expected %s (%s)", node, pick(on, "on", "off"),
                         pick(accepted, "accepted", "denied"), pick(accept, "accept", "deny"), why));
    if (delay != soc_delay)
      tb_error($sformatf("node %0d: SoC answer after %0d cycles, expected %0d (%s)", node, delay,
                         soc_delay, why));
  endtask

  static task automatic expect_meeting(int node, int unsigned offset, logic [31:0] data, bit on,
                                       bit accept, string why);
    bit accepted;
    int delay;
    int waits;
    write_meets_request(node, offset, data, on, accepted, delay, waits);
    if (accepted != accept)
      tb_error($sformatf("node %0d: SoC request %s meeting a write %s, expected %s (%s)", node, pick(
                         on, "on", "off"), pick(accepted, "accepted", "denied"), pick(accept,
                         "accept", "deny"), why));
    if (delay != soc_delay + 1)
      tb_error($sformatf("node %0d: SoC answer %0d cycles after a request that met a write, expected %0d (%s)",
                         node, delay, soc_delay + 1, why));
    if (waits != 0)
      tb_error($sformatf("node %0d: write that met a SoC request held PREADY low %0d more cycles (%s)",
                         node, waits, why));
  endtask

  // Answer delay of a plain SoC request, measured once on an idle node
  static task automatic measure_soc_delay(int node);
    bit accepted;
    soc_request(node, 1'b1, accepted, soc_delay);
    if (!accepted) tb_error($sformatf("node %0d: SoC request on with the cache on denied", node));
    if (soc_delay != 2)
      tb_error($sformatf("node %0d: SoC answer %0d cycles after the request was raised, expected 2",
                         node, soc_delay));
    soc_delay = 2;
  endtask

  // Light traffic on private lines of every core
  static function automatic void light_traffic(int tag_base, int rate);
    make_private_pools(12, tag_base);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, rate);
  endfunction

  // Power registers through the APB port of every node
  static task automatic test_power_regs();
    import sp_node_regs_pkg::*;
    logic [31:0] data;
    power_status_t status;
    bit error;
    int waited;
    start_complex();
    for (int n = 0; n < NODES; n++) begin
      apb_expect(n, SP_NODE_WAY_ENABLE_OFFSET, SP_NODE_WAY_ENABLE_RESET, "WAY_ENABLE");
      apb_expect(n, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_RESET, "POWER_CTRL");
      apb_expect(n, SP_NODE_POWER_STATUS_OFFSET, SP_NODE_POWER_STATUS_RESET, "POWER_STATUS");
      apb_expect(n, SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET, "GATE");
      apb_expect(n, SP_NODE_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS");
    end
    $display("[%0d] power registers at their reset values on %0d node(s)", cycle, NODES);

    // Read-only status and reserved bits
    apb_transfer(0, 1'b1, SP_NODE_POWER_STATUS_OFFSET, 32'hFFFF_FFFF, data, error);
    if (error) tb_error("PSLVERR on a write of POWER_STATUS");
    apb_expect(0, SP_NODE_POWER_STATUS_OFFSET, SP_NODE_POWER_STATUS_RESET, "POWER_STATUS after a write");
    power_write(0, SP_NODE_POWER_CTRL_OFFSET, 32'hFFFF_FFFC, waited);
    apb_expect(0, SP_NODE_POWER_CTRL_OFFSET, 0, "POWER_CTRL after a write of reserved bits");
    power_write(0, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, waited);
    apb_expect(0, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, "POWER_CTRL.HOLD_ON");
    expect_status(0, CACHE_ON, 'hF, "after HOLD_ON");
    power_write(0, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    expect_power_event(0, 0, "after a HOLD_ON write");

    // Writes that start no sequence
    power_write(0, SP_NODE_WAY_ENABLE_OFFSET, 0, waited);
    apb_expect(0, SP_NODE_WAY_ENABLE_OFFSET, 'hF, "WAY_ENABLE after a write of 0");
    expect_status(0, CACHE_ON, 'hF, "after a WAY_ENABLE write of 0");
    set_way_groups(0, 'hF, 0);

    // Reserved bits of WAY_ENABLE, a shutdown and a wake with the power interrupt
    power_write(0, SP_NODE_WAY_ENABLE_OFFSET, 32'hFFFF_FFF7, waited);
    set_way_groups(0, 'h7, 1);
    irq_expected = 1;
    apb_write(0, SP_NODE_IRQ_ENABLE_OFFSET, 32'h1 << POWER_IRQ_BIT);
    apb_expect(0, SP_NODE_IRQ_ENABLE_OFFSET, 32'h1 << POWER_IRQ_BIT, "IRQ_ENABLE.POWER");
    power_write(0, SP_NODE_WAY_ENABLE_OFFSET, 'hF, waited);
    wait_power_idle(0, status);
    tick(2);
    if (node_irq[0] !== 1'b1) tb_error("no interrupt at the end of a group wake with POWER enabled");
    apb_write(0, SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << POWER_IRQ_BIT);
    tick(1);
    if (node_irq[0] !== 1'b0) tb_error("interrupt still high after clearing IRQ_STATUS.POWER");
    apb_write(0, SP_NODE_IRQ_ENABLE_OFFSET, 0);
    irq_expected = 0;
    expect_status(0, CACHE_ON, 'hF, "after the group wake");
    $display("[%0d] power interrupt raised and cleared", cycle);

    // Idle count fields
    apb_write(0, SP_NODE_GATE_OFFSET, 32'hFFFF_FFFF);
    apb_expect(0, SP_NODE_GATE_OFFSET, 32'hFFFF_FFFF, "GATE with every bit written");
    apb_write(0, SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET | 32'h0000_3500);
    apb_expect(0, SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET | 32'h0000_3500, "GATE idle counts");
    apb_write(0, SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET);

    // The node still serves a miss
    single_miss(0, 3, make_line(0, 0, 61, 4000), CMD_RD_SHARED, 0);
  endtask

  // Dirty lines of a node in its cores and its banks, on lines of every home
  static task automatic make_dirty_lines(int node, int set_free, int tag_base);
    for (int k = 0; k < 2 * NUM_CORES; k++) begin
      line_addr_t line = make_line(k % NODES, k % banks, set_free, tag_base + k);
      int core = k % NUM_CORES;
      issue(node, core, CMD_RD_UNIQUE, line);
      issue(node, core, CMD_STORE, line);
      if (k >= NUM_CORES) issue(node, core, CMD_WB_DIRTY, line);
    end
  endtask

  // Every accept and deny of the SoC handshake
  static task automatic test_power_handshake();
    import sp_node_regs_pkg::*;
    int node = NODES - 1;
    int waited;
    start_complex();
    light_traffic(4100, 10);
    measure_soc_delay(node);
    expect_status(node, CACHE_ON, 'hF, "after an on request with the cache on");
    expect_power_event(node, 0, "after an on request with the cache on");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, 0, "POWER_CTRL");

    // Off denied while software holds the cache on
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, waited);
    expect_soc(node, 1'b0, 1'b0, "HOLD_ON set");
    expect_status(node, CACHE_ON, 'hF, "after a denied off request");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, "POWER_CTRL");
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);

    // Off accepted, then every request denied while the sequence runs
    make_dirty_lines(node, 62, 4200);
    tick(300);
    expect_soc(node, 1'b0, 1'b1, "cache on, no hold");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK,
               "POWER_CTRL after an accepted off request");
    expect_soc(node, 1'b0, 1'b0, "cache-off sequence running");
    expect_soc(node, 1'b1, 1'b0, "cache-off sequence running");
    expect_running(node, CACHE_FLUSHING, "during cache off");

    // A WAY_ENABLE write waits for the sequence, and a request meanwhile is denied
    fork
      begin
        power_write(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3, waited);
        $display("[%0d] node %0d: WAY_ENABLE write waited %0d cycles for the sequence", cycle, node,
                 waited);
      end
      begin
        tick(6);
        expect_soc(node, 1'b0, 1'b0, "register write waiting for the sequence");
      end
    join
    if (waited < 20)
      tb_error($sformatf("WAY_ENABLE write during cache off waited only %0d cycles", waited));
    wait_cache_state(node, 1, 0);
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3, "WAY_ENABLE stored with the cache off");

    // Requests with the cache off
    expect_soc(node, 1'b0, 1'b1, "off request with the cache off");
    expect_status(node, CACHE_OFF_STATE, 0, "after an off request with the cache off");
    expect_power_event(node, 0, "after an off request with the cache off");
    power_write(node, SP_NODE_POWER_CTRL_OFFSET,
                SP_NODE_POWER_CTRL_CACHE_OFF_MASK | SP_NODE_POWER_CTRL_HOLD_ON_MASK, waited);
    expect_status(node, CACHE_OFF_STATE, 0, "after HOLD_ON with the cache off");
    expect_soc(node, 1'b0, 1'b0, "HOLD_ON set with the cache off");
    expect_soc(node, 1'b1, 1'b1, "on request with the cache off and HOLD_ON set");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK,
               "POWER_CTRL after an accepted on request");
    expect_soc(node, 1'b1, 1'b0, "cache-on sequence running");
    expect_running(node, CACHE_WAKING, "during cache on");
    wait_cache_state(node, 0, 'h3);
    wait_node_active(node);
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3, "WAY_ENABLE after cache on");
    set_way_groups(node, 'hF, 1);

    // Software can turn the cache off while it holds it on
    power_write(node, SP_NODE_POWER_CTRL_OFFSET,
                SP_NODE_POWER_CTRL_CACHE_OFF_MASK | SP_NODE_POWER_CTRL_HOLD_ON_MASK, waited);
    wait_cache_state(node, 1, 0);
    expect_soc(node, 1'b1, 1'b1, "on request after software turned the cache off");
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    expect_status(node, CACHE_ON, 'hF, "after clearing HOLD_ON");

    // Off request in the first cycle after reset
    stop_random();
    wait_idle();
    reset_with_request(node, 1'b0);
    wait_cache_state(node, 1, 0);
    expect_soc(node, 1'b1, 1'b1, "on request after an off request at reset");
    wait_cache_state(node, 0, 'hF);
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
    light_traffic(4300, 20);
    tick(1000);
    stop_random();
    wait_idle();
  endtask

  // Reset every node and raise a SoC request on one in the first cycle after it
  static task automatic reset_with_request(int node, bit on);
    int accepts = soc_accepts[node];
    int denies = soc_denies[node];
    longint unsigned start;
    watchdog_on = 0;
    node_rst = '1;
    tick(MAX_LINK_DELAY + 12);
    ref_model.reset();
    node_rst = '0;
    node_power_req_valid[node] = 1'b1;
    node_power_req_on[node] = on;
    start = cycle;
    await_soc(node, accepts, denies, start, 1'b1, "request in the first cycle after reset");
  endtask

  // A SoC request and a power register write in one cycle (design review R14)
  static task automatic test_power_arbiter();
    import sp_node_regs_pkg::*;
    int node = NODES - 1;
    int waited;
    power_status_t waited_status;
    start_complex();
    light_traffic(4400, 10);
    measure_soc_delay(node);

    // HOLD_ON written as an off request arrives
    expect_meeting(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, 1'b0, 1'b0,
                   "HOLD_ON set by the write");
    expect_status(node, CACHE_ON, 'hF, "after an off request denied by HOLD_ON");
    expect_meeting(node, SP_NODE_POWER_CTRL_OFFSET, 0, 1'b0, 1'b1, "HOLD_ON cleared by the write");
    wait_cache_state(node, 1, 0);
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, "POWER_CTRL");

    // Cache on started by the write, the request denied
    expect_meeting(node, SP_NODE_POWER_CTRL_OFFSET, 0, 1'b1, 1'b0, "cache on started by the write");
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);

    // A way shutdown started by the write, then a write that changes nothing
    expect_meeting(node, SP_NODE_WAY_ENABLE_OFFSET, 'h7, 1'b1, 1'b0, "way shutdown started by the write");
    wait_power_idle(node, waited_status);
    expect_status(node, CACHE_ON, 'h7, "after the way shutdown");
    expect_power_event(node, 1, "after the way shutdown");
    expect_meeting(node, SP_NODE_WAY_ENABLE_OFFSET, 'h7, 1'b1, 1'b1, "WAY_ENABLE unchanged");
    expect_status(node, CACHE_ON, 'h7, "after an unchanged WAY_ENABLE");

    // Cache off started by the write, then a WAY_ENABLE write stored while off
    expect_meeting(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, 1'b0, 1'b0,
                   "cache off started by the write");
    wait_cache_state(node, 1, 0);
    expect_meeting(node, SP_NODE_WAY_ENABLE_OFFSET, 'hF, 1'b0, 1'b1, "off request with the cache off");
    expect_status(node, CACHE_OFF_STATE, 0, "after WAY_ENABLE written with the cache off");
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);
    tick(500);
    stop_random();
    wait_idle();
  endtask

  // Wait until every directed command has left its core
  static task automatic wait_commands();
    longint unsigned start = cycle;
    forever begin
      bit empty = 1;
      for (int slot = 0; slot < slots(); slot++) if (cmd_q[slot].size() != 0) empty = 0;
      if (empty) return;
      if (cycle - start > longint'(IDLE_TIMEOUT)) begin
        show_pending();
        fatal("directed commands still queued");
      end
      tick();
    end
  endtask

  static function automatic int lines_held(int node, line_addr_t lines[$]);
    int count = 0;
    foreach (lines[i]) begin
      for (int core = 0; core < NUM_CORES; core++)
      if (ref_model.state_of(lines[i], slot_of(node, core)) != STATE_I) begin
        count++;
        break;
      end
    end
    return count;
  endfunction

  static function automatic int reads_of(line_addr_t lines[$]);
    int count = 0;
    foreach (mem_read_log[home_node(lines[0])][i])
    foreach (lines[k]) if (mem_read_log[home_node(lines[0])][i] == lines[k]) count++;
    return count;
  endfunction

  // Read a fresh set's lines with one core and again with another, counting memory reads
  static task automatic fill_and_reread(int node, int set_free, int tag_base, int count,
                                        output int reads);
    line_addr_t lines[$];
    int start;
    for (int k = 0; k < count; k++) lines.push_back(make_line(node, 0, set_free, tag_base + k));
    start = reads_of(lines);
    foreach (lines[k]) issue(node, 3, CMD_READ, lines[k]);
    wait_commands();
    tick(200);
    foreach (lines[k]) issue(node, 4, CMD_READ, lines[k]);
    wait_commands();
    tick(200);
    reads = reads_of(lines) - start;
    $display("[%0d] node %0d: %0d lines of one set read twice with %0d memory reads", cycle, node,
             count, reads);
  endtask

  // Way shutdown in steps down to one group and back, with traffic and dirty lines of every group
  static task automatic test_way_shutdown();
    int node = 0;
    int reader = NODES - 1;
    line_addr_t group_lines[$];
    int reads;
    int waited;
    start_complex();
    light_traffic(4500, 20);
    bp_phase = PHASE_RANDOM;
    clear_stats();

    // One full set, dirty in the cores and in the bank
    for (int k = 0; k < WAYS; k++) begin
      line_addr_t line = make_line(node, 0, 61, 4600 + k);
      int core = k % NUM_CORES;
      group_lines.push_back(line);
      issue(node, core, CMD_RD_UNIQUE, line);
      issue(node, core, CMD_STORE, line);
      if (k % 2 == 1) issue(node, core, CMD_WB_DIRTY, line);
    end
    wait_commands();
    tick(300);
    $display("[%0d] node %0d: %0d lines of one set held dirty, %0d of them by cores", cycle, node,
             WAYS, lines_held(node, group_lines));

    // Down to one group, the second write waiting for the first shutdown
    power_write(node, sp_node_regs_pkg::SP_NODE_WAY_ENABLE_OFFSET, 'h7, waited);
    set_way_groups(node, 'h3, 1);
    set_way_groups(node, 'h1, 1);
    if (lines_held(node, group_lines) > WAYS / WAY_GROUPS)
      tb_error($sformatf("cores of node %0d hold %0d lines of one set with one group open", node,
                         lines_held(node, group_lines)));

    // One group takes four lines of a set
    fill_and_reread(node, 62, 4700, 8, reads);
    if (reads < 8 + 4) tb_error($sformatf("8 lines of one set re-read with one group open took %0d memory reads",
                                          reads));

    // Back to every group
    set_way_groups(node, 'hF, 1);
    fill_and_reread(node, 63, 4800, WAYS, reads);
    if (reads != WAYS) tb_error($sformatf("%0d lines of one set re-read with every group open took %0d memory reads",
                                          WAYS, reads));

    // The flushed lines read back by another node
    foreach (group_lines[k]) issue(reader, k % NUM_CORES, CMD_READ, group_lines[k]);
    tick(1000);
    stop_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    report_random();
  endtask

  // A group shut down while a miss tracker holds a victim in it
  static task automatic test_way_shutdown_victim();
    int node = 0;
    int holder = 1;
    int reached = 0;
    int masks[2] = '{'hE, 'h1};
    start_complex();
    for (int trial = 0; trial < 2; trial++) begin
      line_addr_t lines[$];
      power_status_t status;
      int waited;
      for (int k = 0; k <= WAYS; k++) lines.push_back(make_line(node, 0, 40 + trial, 4900 + k));

      // The first line dirty in one core, the rest dirty in the bank and used after it
      issue(node, holder, CMD_RD_UNIQUE, lines[0]);
      issue(node, holder, CMD_STORE, lines[0]);
      wait_idle();
      for (int k = 1; k < WAYS; k++) begin
        issue(node, 2, CMD_RD_UNIQUE, lines[k]);
        issue(node, 2, CMD_STORE, lines[k]);
        issue(node, 2, CMD_WB_DIRTY, lines[k]);
      end
      wait_idle();
      for (int k = 1; k < WAYS; k++) begin
        issue(node, 3, CMD_RD_SHARED, lines[k]);
        issue(node, 3, CMD_EVICT_CLEAN, lines[k]);
      end
      wait_idle();
      tick(50);

      // A miss whose victim's core does not answer yet
      snoop_hold[slot_of(node, holder)] = 1;
      issue(node, 4, CMD_RD_SHARED, lines[WAYS]);
      tick(200);
      $display("[%0d] trial %0d: %0d snoops wait at the holding core", cycle, trial,
               snoops_open[slot_of(node, holder)]);

      // Shut down groups while the victim is held
      power_write(node, sp_node_regs_pkg::SP_NODE_WAY_ENABLE_OFFSET, 32'(masks[trial]), waited);
      tick(1000);
      read_status(node, status);
      $display("[%0d] trial %0d: WAY_ENABLE %h written, %s", cycle, trial, masks[trial],
               status_text(status));
      if (status.busy && status.step == STEP_FLUSH) reached++;
      snoop_hold[slot_of(node, holder)] = 0;
      wait_power_idle(node, status);
      expect_status(node, CACHE_ON, masks[trial], "after a shutdown that met a held victim");
      expect_power_event(node, 1, "after the shutdown");
      wait_idle();

      // Every line read back, then every group open again
      foreach (lines[k]) issue((node + 1) % NODES, k % NUM_CORES, CMD_READ, lines[k]);
      wait_idle();
      set_way_groups(node, 'hF, 1);
    end
    $display("[%0d] the walker waited for a held victim in %0d of 2 trials", cycle, reached);
    if (reached == 0) tb_error("no trial had the walker wait for a tracker holding a victim");
  endtask

  // Lines of one home for the I/O masters, one per cache set of the pools
  static function automatic void make_io_pool(int home, int lines, int tag_base);
    io_pool.delete();
    for (int k = 0; k < lines; k++) io_pool.push_back(make_line(home, k % banks, k, tag_base));
  endfunction

  static function automatic void start_io_traffic(int gap);
    for (int n = 0; n < NODES; n++) begin
      io_random_on[n]  = 1;
      io_random_gap[n] = gap;
    end
  endfunction

  static function automatic int io_bursts_done();
    int total = 0;
    for (int n = 0; n < NODES; n++) total += io_reads_done[n] + io_writes_done[n];
    return total;
  endfunction

  static function automatic int fills_of_others(int node);
    int total = 0;
    for (int slot = 0; slot < slots(); slot++)
    if (slot / NUM_CORES != node) total += fills_done[slot] + grants_done[slot];
    return total;
  endfunction

  // Queue one read per core of a node, which must leave with the port's first credit
  static function automatic void queue_first_reads(int node, int set_free, int tag);
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot = slot_of(node, core);
      random_on[slot] = 0;
      first_credit_cycle[slot] = 0;
      first_request_cycle[slot] = 0;
      issue(node, core, CMD_READ, make_line(core % NODES, core % banks, set_free, tag + core));
    end
  endfunction

  static function automatic void check_first_reads(int node);
    for (int core = 0; core < NUM_CORES; core++) begin
      int slot = slot_of(node, core);
      if (first_credit_cycle[slot] != active_rise_cycle[slot])
        tb_error($sformatf("%s: first request credit %0d cycles after core_active rose", slot_name(
                           slot), first_credit_cycle[slot] - active_rise_cycle[slot]));
      if (first_request_cycle[slot] != first_credit_cycle[slot])
        tb_error($sformatf("%s: first request not sent in the cycle after its credit", slot_name(slot)
                 ));
    end
  endfunction

  // Cache off in mid-traffic while other dies and the I/O ports use this die's memory (R8, R18)
  static task automatic test_cache_off_traffic();
    import sp_node_regs_pkg::*;
    int node = 0;
    start_complex();
    measure_soc_delay(node);
    make_private_pools(16, 5000);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 25);
    make_io_pool(node, 16, 5100);
    start_io_traffic(30);
    bp_phase = PHASE_RANDOM;
    clear_stats();
    tick(1500);

    // Once through the SoC handshake and once through POWER_CTRL
    for (int round = 0; round < 2; round++) begin
      int fills_before;
      int io_before;
      int requests;
      int waited;
      make_dirty_lines(node, 63, 5200 + 32 * round);
      wait_commands();
      tick(100);
      $display("[%0d] round %0d: turning node %0d's cache off in mid-traffic", cycle, round, node);
      if (round == 0) expect_soc(node, 1'b0, 1'b1, "cache on");
      else power_write(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, waited);
      wait_cache_state(node, 1, 0);
      requests = 0;
      for (int core = 0; core < NUM_CORES; core++)
      requests += requests_dropped[slot_of(node, core)];
      $display("[%0d] node %0d off, %0d core requests dropped at its ports so far", cycle, node,
               requests);

      // The home and the I/O port keep serving with the cache off
      fills_before = fills_of_others(node);
      io_before = io_bursts_done();
      tick(2000);
      $display("[%0d] with the cache off: %0d fills at other nodes, %0d I/O bursts", cycle,
               fills_of_others(node) - fills_before, io_bursts_done() - io_before);
      if (io_bursts_done() == io_before) tb_error("no I/O burst completed with the cache off");
      if (NODES > 1 && fills_of_others(node) == fills_before)
        tb_error("no fill at another node with the cache off");

      // Back on, with a request waiting at every port
      queue_first_reads(node, 60, 5300 + 16 * round);
      if (round == 0) expect_soc(node, 1'b1, 1'b1, "cache off");
      else power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
      wait_cache_state(node, 0, 'hF);
      wait_node_active(node);
      wait_commands();
      tick(50);
      check_first_reads(node);
      $display("[%0d] node %0d on, every port sent its first request with its first credit", cycle,
               node);
      for (int core = 0; core < NUM_CORES; core++) random_mix(slot_of(node, core), 25);
      tick(1500);
    end

    // Drain and read every I/O line back
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    foreach (io_pool[k]) begin
      issue(node, k % NUM_CORES, CMD_READ, io_pool[k]);
      io_read_line((k + 1) % NODES, k % 16, io_pool[k]);
    end
    wait_idle();
    report_random();
    report_io_random();
  endtask

  // Wait for the answer to a SoC request raised at start and lower it
  static task automatic await_soc(int node, int accepts, int denies, longint unsigned start, bit accept,
                                  string why);
    while (soc_accepts[node] == accepts && soc_denies[node] == denies) begin
      if (cycle - start > longint'(SOC_ANSWER_TIMEOUT))
        fatal($sformatf("node %0d: no answer to a SoC request (%s)", node, why));
      tick();
    end
    node_power_req_valid[node] = 1'b0;
    if (soc_answer_cycle[node] - start != longint'(soc_delay))
      tb_error($sformatf("node %0d: SoC request answered after %0d cycles, expected %0d (%s)", node,
                         soc_answer_cycle[node] - start, soc_delay, why));
    if ((soc_accepts[node] != accepts) != accept)
      tb_error($sformatf("node %0d: SoC request %s (%s)", node, pick(accept, "denied", "accepted"),
                         why));
    $display("[%0d] node %0d: SoC request answered (%s)", cycle, node, why);
  endtask

  // Reset every node in the access phase of an APB read, with a SoC request on in the first cycle
  static task automatic reset_during_access(int node, int unsigned offset, int soc_node,
                                            output logic [31:0] data, output int waits);
    int accepts = soc_accepts[soc_node];
    int denies = soc_denies[soc_node];
    longint unsigned start;
    watchdog_on = 0;
    node_rst = '1;
    tick(MAX_LINK_DELAY + 12);
    ref_model.reset();
    node_apb_psel[node] = 1'b1;
    node_apb_penable[node] = 1'b0;
    node_apb_pwrite[node] = 1'b0;
    node_apb_paddr[node] = APB_ADDR_BITS'(offset);
    tick();
    node_apb_penable[node] = 1'b1;
    tick(2);
    if (node_apb_pready[node] !== 1'b0) tb_error($sformatf("node %0d: PREADY during reset", node));

    // Release every node together
    node_rst = '0;
    node_power_req_valid[soc_node] = 1'b1;
    node_power_req_on[soc_node] = 1'b1;
    start = cycle;
    waits = 0;
    tick();
    while (node_apb_pready[node] !== 1'b1) begin
      if (waits == 16) fatal($sformatf("node %0d: no PREADY after reset", node));
      waits++;
      tick();
    end
    data = node_apb_prdata[node];
    tick();
    node_apb_psel[node] = 1'b0;
    node_apb_penable[node] = 1'b0;
    await_soc(soc_node, accepts, denies, start, 1'b1, "on request in the first cycle after reset");
    $display("[%0d] reset released in the access phase of an APB read", cycle);
  endtask

  // Each reset alone in mid-traffic: the whole complex during power sequences, then the cache domain
  static task automatic test_power_reset();
    import sp_node_regs_pkg::*;
    int node = 0;
    int other = NODES - 1;
    logic [31:0] data;
    int waits;
    int waited;
    power_status_t status;
    start_complex();
    measure_soc_delay(node);
    light_traffic(5400, 30);
    make_io_pool(other, 12, 5500);
    start_io_traffic(40);
    bp_phase = PHASE_RANDOM;
    tick(1000);

    // Power sequences running when the reset comes
    power_write(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3, waited);
    if (other != node) expect_soc(other, 1'b0, 1'b1, "cache on");
    tick(20);
    read_status(node, status);
    $display("[%0d] resetting every node in mid-traffic, node %0d %s", cycle, node, status_text(status
             ));
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    for (int n = 0; n < NODES; n++) begin
      io_burst_q[n].delete();
      if (n % 2 == 0) io_read_line(n, n, io_pool[n]);
      else io_write_line(n, n, io_pool[n], '1);
      queue_first_reads(n, 59, 5600 + 8 * n);
    end
    reset_during_access(node, SP_NODE_POWER_STATUS_OFFSET, other, data, waits);
    if (waits != 0 || data !== SP_NODE_POWER_STATUS_RESET)
      tb_error($sformatf("APB read across the reset: PREADY %0d cycles late, POWER_STATUS %h", waits,
                         data));
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
    wait_idle();
    for (int n = 0; n < NODES; n++) begin
      check_first_reads(n);
      if (io_first_take_edge[n] != 2)
        tb_error($sformatf("node %0d: burst offered in the first cycle after reset taken at edge %0d",
                           n, io_first_take_edge[n]));
      apb_expect(n, SP_NODE_WAY_ENABLE_OFFSET, SP_NODE_WAY_ENABLE_RESET, "WAY_ENABLE after reset");
      apb_expect(n, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_RESET, "POWER_CTRL after reset");
      expect_status(n, CACHE_ON, 'hF, "after reset");
      expect_power_event(n, 0, "after reset");
    end
    $display("[%0d] every node came up on, with each first access taken at once", cycle);

    // The cache domain alone, reset by cache off and on in mid-traffic
    light_traffic(5700, 30);
    start_io_traffic(40);
    bp_phase = PHASE_RANDOM;
    tick(800);
    expect_soc(node, 1'b0, 1'b1, "cache on");
    wait_cache_state(node, 1, 0);
    tick(300);
    queue_first_reads(node, 58, 5800);
    expect_soc(node, 1'b1, 1'b1, "cache off");
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);
    wait_commands();
    tick(50);
    check_first_reads(node);
    for (int core = 0; core < NUM_CORES; core++) random_mix(slot_of(node, core), 30);
    tick(1000);
    stop_random();
    stop_io_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    report_random();
  endtask
endclass
