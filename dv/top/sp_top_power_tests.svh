// Power manager tests, included in sp_top_tb

localparam int GATE_FIGURE_CYCLES = 32;
localparam int WAKE_TARGET = 2;
localparam int SOC_ANSWER_TIMEOUT = 64;

// Bank clock gate enables and the last cycle with core port traffic, per node
logic [MAX_BANKS-1:0] bank_gate_open[NODES];
longint unsigned gate_close_cycle[NODES][MAX_BANKS];
longint unsigned gate_open_cycle[NODES][MAX_BANKS];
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
      if (!bank_gate_was_open[n][b] && bank_gate_open[n][b]) gate_open_cycle[n][b] = cycle;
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

always @(posedge clk) begin
  for (int n = 0; n < NODES; n++) begin
    if (node_rst[n]) continue;
    if (node_power_accept[n] && node_power_deny[n])
      tb_error($sformatf("node %0d: power_accept and power_deny in one cycle", n));
    if (node_power_accept[n]) soc_accepts[n]++;
    if (node_power_deny[n]) soc_denies[n]++;
    if (node_power_accept[n] || node_power_deny[n]) soc_answer_cycle[n] = cycle;
  end
end

// Raise a request, wait for its answer and lower it in the cycle after
task automatic soc_request(int node, bit on, output bit accepted, output int answer_delay);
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

task automatic apb_read(int node, int unsigned offset, output logic [31:0] data);
  bit error;
  apb_transfer(node, 1'b0, offset, '0, data, error);
  if (error) tb_error($sformatf("node %0d: PSLVERR on a read of offset %h", node, offset));
endtask

// Idle count of every bank gate through the GATE register
task automatic set_gate_idle(int node, int idle);
  import sp_node_regs_pkg::*;
  logic [31:0] value;
  apb_read(node, SP_NODE_GATE_OFFSET, value);
  value = (value & ~SP_NODE_GATE_GATE_IDLE_MASK) | (32'(idle) << SP_NODE_GATE_GATE_IDLE_SHIFT);
  apb_write(node, SP_NODE_GATE_OFFSET, value);
  apb_expect(node, SP_NODE_GATE_OFFSET, value, "GATE");
endtask

// Wait until every bank gate of a node has closed
task automatic wait_gates_closed(int node, int limit);
  for (int i = 0; i < limit; i++) begin
    if ((bank_gate_open[node] & ((MAX_BANKS'(1) << banks) - 1)) == '0) return;
    tick();
  end
  tb_error($sformatf("node %0d: bank gates %b still open %0d cycles on", node, bank_gate_open[node],
                     limit));
endtask

// Cycles from the last core port transfer to the close of one bank's gate, after one hit. The
// core drops the line silently, so the fill acknowledgment is the bank's last event.
task automatic gate_delay(int node, int bank, int tag, output int delay);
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
task automatic hit_with_gate(int node, int bank, int tag, bit closed, output int latency);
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
task automatic test_gate_idle();
  int idle_counts[$] = '{8, 1, 4, 30, 200};
  int offset = -1000;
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
    if (offset == -1000) offset = node_offset;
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
