// Register tests through the node's APB port

initial begin
  node_apb_psel = '0;
  node_apb_penable = '0;
  node_apb_pwrite = '0;
  for (int n = 0; n < NODES; n++) begin
    node_apb_paddr[n]  = '0;
    node_apb_pwdata[n] = '0;
  end
end

// Power sequence running, as POWER_STATUS.BUSY reads in each cycle
logic [NODES-1:0] power_busy;

for (genvar n = 0; n < NODES; n++) begin : power_probe
  assign power_busy[n] = nodes[n].dut.u_power.registers.status.busy;
end

// A transfer that has waited this long for a power sequence gives up
localparam int POWER_SEQUENCE_LIMIT = 40000;

// Cycle in which the last transfer of each node saw PREADY
longint unsigned apb_ready_cycle[NODES];

class sp_top_regs_tests extends sp_top_perf_tests;
  // One APB transfer on one node, driven on falling edges. Every transfer has one wait state,
  // except a write to WAY_ENABLE or POWER_CTRL, which is granted in the first access cycle with
  // BUSY low and completes in the cycle after its grant.
  static task automatic apb_timed_transfer(int node, bit is_write, int unsigned offset, logic [31:0] wdata,
                                           output logic [31:0] rdata, output bit error,
                                           output int wait_states);
    import sp_node_regs_pkg::*;
    bit may_wait = is_write && (offset == SP_NODE_WAY_ENABLE_OFFSET ||
                                offset == SP_NODE_POWER_CTRL_OFFSET);
    int grant = -1;
    int access = 0;
    @(negedge clk);
    node_apb_psel[node] = 1'b1;
    node_apb_penable[node] = 1'b0;
    node_apb_pwrite[node] = is_write;
    node_apb_paddr[node] = APB_ADDR_BITS'(offset);
    node_apb_pwdata[node] = wdata;
    @(negedge clk);
    node_apb_penable[node] = 1'b1;

    // Follow the access cycles until PREADY
    forever begin
      if (node_apb_pready[node] === 1'b1) begin
        if (grant < 0 || access != grant + 1)
          tb_error($sformatf("node %0d: PREADY for offset %h in access cycle %0d, expected %s", node,
                             offset, access, grant < 0 ? "a later cycle" : $sformatf(
                             "cycle %0d", grant + 1)));
        break;
      end
      if (grant >= 0 && access > grant)
        fatal($sformatf("node %0d: no PREADY for offset %h in the cycle after its grant", node,
                        offset));
      if (grant < 0 && (!may_wait || power_busy[node] !== 1'b1)) grant = access;
      if (access == POWER_SEQUENCE_LIMIT)
        fatal($sformatf("node %0d: write of offset %h still waiting for a power sequence after %0d cycles",
                        node, offset, access));
      access++;
      @(negedge clk);
    end
    wait_states = access;
    apb_ready_cycle[node] = cycle;
    rdata = node_apb_prdata[node];
    error = node_apb_pslverr[node];
    @(negedge clk);
    node_apb_psel[node] = 1'b0;
    node_apb_penable[node] = 1'b0;
  endtask

  static task automatic apb_transfer(int node, bit is_write, int unsigned offset, logic [31:0] wdata,
                                     output logic [31:0] rdata, output bit error);
    int wait_states;
    apb_timed_transfer(node, is_write, offset, wdata, rdata, error, wait_states);
  endtask

  static task automatic apb_expect(int node, int unsigned offset, logic [31:0] expected,
                                   string what);
    logic [31:0] data;
    bit error;
    apb_transfer(node, 1'b0, offset, '0, data, error);
    if (error || data !== expected)
      tb_error(
          $sformatf(
          "node %0d: %s reads %h with PSLVERR %0d, expected %h", node, what, data, error, expected));
  endtask

  static task automatic apb_write(int node, int unsigned offset, logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_transfer(node, 1'b1, offset, data, unused, error);
    if (error) tb_error($sformatf("node %0d: PSLVERR on a write of offset %h", node, offset));
  endtask

  // Identification, settings and an illegal opcode followed into the error log and interrupt
  static task automatic test_regs();
    import sp_node_regs_pkg::*;
    line_addr_t line = make_line(0, 0, 43, 1300);
    int slot = slot_of(0, 3);
    logic [31:0] data;
    bit error;
    start_complex();

    for (int n = 0; n < NODES; n++) begin
      logic [31:0] config_value = 32'(RING_EN) | (32'(LAYOUT) << 1) | (32'(banks) << 4) |
          (32'(n) << 8);
      apb_expect(n, SP_NODE_ID_OFFSET, SP_NODE_ID_RESET, "ID");
      apb_expect(n, SP_NODE_CONFIG_OFFSET, config_value, "CONFIG");
      apb_expect(n, SP_NODE_STATUS_OFFSET, SP_NODE_STATUS_INIT_DONE_MASK, "STATUS");
      apb_expect(n, SP_NODE_RETRY_OFFSET, SP_NODE_RETRY_RESET, "RETRY");
      apb_expect(n, SP_NODE_GATE_OFFSET, SP_NODE_GATE_RESET, "GATE");
      apb_expect(n, SP_NODE_WAY_ENABLE_OFFSET, SP_NODE_WAY_ENABLE_RESET, "WAY_ENABLE");
      apb_write(n, SP_NODE_SCRATCH_OFFSET, 32'hC0DE_0000 | 32'(n));
      apb_transfer(n, 1'b1, 32'h018, 32'hFFFF_FFFF, data, error);
      if (!error) tb_error($sformatf("node %0d: no PSLVERR on a write of an unmapped offset", n));
    end
    for (int n = 0; n < NODES; n++)
      apb_expect(n, SP_NODE_SCRATCH_OFFSET, 32'hC0DE_0000 | 32'(n), "SCRATCH");
    $display("[%0d] identification and settings read on %0d node(s)", cycle, NODES);

    // An illegal opcode is a protocol error of the core ports
    apb_write(0, SP_NODE_IRQ_ENABLE_OFFSET, 32'h1 << SP_NODE_CATEGORY_PROTOCOL);
    irq_expected = 1;
    cmd_q[slot].push_back('{kind: CMD_RAW, addr: line, raw_op: 3'd6});
    expected_errors[slot]++;
    wait_idle();
    tick(4);
    if (node_irq !== NODES'(1))
      tb_error($sformatf("interrupts %b after an illegal opcode", node_irq));
    apb_expect(0, SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 32'h1_0000, "ERR_COUNT_PROTOCOL");
    apb_expect(0, SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << SP_NODE_CATEGORY_PROTOCOL, "IRQ_STATUS");
    apb_expect(0, SP_NODE_UE_LOG_OFFSET,
               SP_NODE_LOG_VALID_MASK | (32'(ERR_CORE_OPCODE) << 4) |
               (SP_NODE_SOURCE_CORE_PORTS << SP_NODE_LOG_SOURCE_SHIFT),
               "UE_LOG");
    apb_expect(0, SP_NODE_UE_ADDR_LO_OFFSET, {line[25:0], 6'b0}, "UE_ADDR_LO");
    apb_expect(0, SP_NODE_UE_ADDR_HI_OFFSET, 32'(line[39:26]), "UE_ADDR_HI");
    for (int n = 1; n < NODES; n++)
      apb_expect(n, SP_NODE_ERR_COUNT_PROTOCOL_OFFSET, 0, "ERR_COUNT_PROTOCOL");

    // Clearing the status lowers the interrupt
    apb_write(0, SP_NODE_IRQ_STATUS_OFFSET, SP_NODE_IRQ_MASK);
    tick(1);
    if (node_irq !== '0) tb_error($sformatf("interrupts %b after clearing IRQ_STATUS", node_irq));
    irq_expected = 0;
    apb_write(0, SP_NODE_UE_LOG_OFFSET, SP_NODE_LOG_VALID_MASK | SP_NODE_LOG_OVERFLOW_MASK);
    apb_expect(0, SP_NODE_UE_LOG_OFFSET,
               32'(ERR_CORE_OPCODE) << 4 | (SP_NODE_SOURCE_CORE_PORTS << SP_NODE_LOG_SOURCE_SHIFT),
               "UE_LOG after clearing");
    $display("[%0d] illegal opcode counted, logged and raised on irq", cycle);

    // The node still serves a miss
    single_miss(0, 3, line, CMD_RD_SHARED, 2 * hops(0, home_node(line)));
  endtask
endclass
