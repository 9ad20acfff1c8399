// Power register writes during power sequences

localparam int STEP_GROUP_WAKE = 6;

// Cycle in which each node's interrupt last rose
longint unsigned irq_rise_cycle[NODES];
bit irq_was_high[NODES];

always @(negedge clk) begin
  for (int n = 0; n < NODES; n++) begin
    if (node_irq[n] === 1'b1 && !irq_was_high[n]) irq_rise_cycle[n] = cycle;
    irq_was_high[n] = node_irq[n] === 1'b1;
  end
end

class sp_top_power_write_tests extends sp_top_gate_tests;
  static function automatic string register_name(int unsigned offset);
    import sp_node_regs_pkg::*;
    if (offset == SP_NODE_WAY_ENABLE_OFFSET) return "WAY_ENABLE";
    if (offset == SP_NODE_POWER_CTRL_OFFSET) return "POWER_CTRL";
    return "POWER_STATUS";
  endfunction

  // Write a power register while a sequence runs. A write of WAY_ENABLE or POWER_CTRL must complete
  // in the cycle the power interrupt rises at the end of the sequence, and a write of POWER_STATUS
  // keeps its single wait state and changes nothing.
  static task automatic write_during_sequence(int node, int unsigned offset, logic [31:0] data);
    import sp_node_regs_pkg::*;
    power_status_t status;
    logic [31:0] unused;
    bit error;
    int waits;

    // Clear the power event, so the interrupt rises at the end of this sequence
    apb_write(node, SP_NODE_IRQ_STATUS_OFFSET, 32'h1 << POWER_IRQ_BIT);
    read_status(node, status);
    if (!status.busy) begin
      tb_error($sformatf(
               "node %0d: no sequence running for the %s write, %s",
               node,
               register_name(
                   offset
               ),
               status_text(
                   status
               )
               ));
      return;
    end
    if (node_irq[node] !== 1'b0)
      tb_error($sformatf("node %0d: interrupt high before the sequence ended", node));

    apb_timed_transfer(node, 1'b1, offset, data, unused, error, waits);
    if (error) tb_error($sformatf("node %0d: PSLVERR on a %s write", node, register_name(offset)));
    $display(
        "[%0d] node %0d: %s write of %h during a sequence in state %0d step %0d, %0d wait states",
        cycle, node, register_name(offset), data, status.state, status.step, waits);

    if (offset == SP_NODE_POWER_STATUS_OFFSET) begin
      if (waits != 1)
        tb_error($sformatf("node %0d: POWER_STATUS write took %0d wait states", node, waits));
      expect_running(node, status.state, "after a POWER_STATUS write");
      return;
    end
    if (waits < 2)
      tb_error($sformatf(
               "node %0d: %s write did not wait for the sequence", node, register_name(offset)));
    if (irq_rise_cycle[node] != apb_ready_cycle[node])
      tb_error($sformatf(
               "node %0d: %s write completed in cycle %0d, the power interrupt rose in %0d",
               node,
               register_name(
                   offset
               ),
               apb_ready_cycle[node],
               irq_rise_cycle[node]
               ));
  endtask

  // The state right after a write that started a sequence of its own
  static task automatic expect_started(int node, int state, int step, string what);
    power_status_t status;
    read_status(node, status);
    if (status.state != state || !status.busy || (step != 0 && status.step != step))
      tb_error($sformatf(
               "node %0d %s: POWER_STATUS %s, expected state %0d with step %0d running",
               node,
               what,
               status_text(
                   status
               ),
               state,
               step
               ));
  endtask

  // Start a way shutdown or wake by WAY_ENABLE, which must not wait with no sequence running
  static task automatic start_way_sequence(int node, int groups);
    import sp_node_regs_pkg::*;
    int waits;
    power_write(node, SP_NODE_WAY_ENABLE_OFFSET, 32'(groups), waits);
    if (waits != 1)
      tb_error($sformatf(
               "node %0d: WAY_ENABLE write with no sequence took %0d wait states", node, waits));
  endtask

  // Each power register written while a way shutdown, a cache off and a cache on run
  static task automatic test_power_write_sequence();
    import sp_node_regs_pkg::*;
    int node = 0;
    int waits;
    power_status_t status;
    logic [31:0] irq_status;
    start_complex();
    measure_soc_delay(node);
    light_traffic(6400, 10);
    irq_expected = 1;
    apb_write(node, SP_NODE_IRQ_ENABLE_OFFSET, 32'h1 << POWER_IRQ_BIT);

    // Way shutdown: POWER_STATUS ignored, then WAY_ENABLE applied as a second shutdown
    make_dirty_lines(node, 60, 6500);
    wait_commands();
    tick(200);
    start_way_sequence(node, 'h7);
    write_during_sequence(node, SP_NODE_POWER_STATUS_OFFSET, 32'hFFFF_FFFF);
    write_during_sequence(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3);
    expect_started(node, CACHE_ON, STEP_FLUSH, "after WAY_ENABLE waited for a shutdown");

    // Way shutdown: HOLD_ON stored, no sequence
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK);
    expect_status(node, CACHE_ON, 'h3, "after HOLD_ON waited for a shutdown");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_HOLD_ON_MASK, "POWER_CTRL");
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 'h3, "WAY_ENABLE");
    expect_power_event(node, 1, "after the second shutdown");
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waits);

    // Way shutdown: a cache off started by POWER_CTRL once it ends
    start_way_sequence(node, 'h1);
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK);
    expect_started(node, CACHE_FLUSHING, 0, "after CACHE_OFF waited for a shutdown");
    wait_cache_state(node, 1, 0);
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 'h1, "WAY_ENABLE with the cache off");
    $display("[%0d] node %0d: writes during way shutdowns done", cycle, node);

    // Cache on: POWER_STATUS ignored, then WAY_ENABLE applied as a group wake once on
    expect_soc(node, 1'b1, 1'b1, "cache off");
    write_during_sequence(node, SP_NODE_POWER_STATUS_OFFSET, 32'hFFFF_FFFF);
    write_during_sequence(node, SP_NODE_WAY_ENABLE_OFFSET, 'hF);
    expect_started(node, CACHE_ON, STEP_GROUP_WAKE, "after WAY_ENABLE waited for cache on");
    wait_power_idle(node, status);
    expect_status(node, CACHE_ON, 'hF, "after the group wake");
    expect_power_event(node, 1, "after the group wake");
    wait_node_active(node);

    // Cache off: POWER_STATUS ignored, then WAY_ENABLE stored for the next cache on
    expect_soc(node, 1'b0, 1'b1, "cache on");
    write_during_sequence(node, SP_NODE_POWER_STATUS_OFFSET, 32'hFFFF_FFFF);
    write_during_sequence(node, SP_NODE_WAY_ENABLE_OFFSET, 'h5);
    expect_status(node, CACHE_OFF_STATE, 0, "after WAY_ENABLE waited for cache off");
    apb_expect(node, SP_NODE_WAY_ENABLE_OFFSET, 'h5, "WAY_ENABLE stored with the cache off");
    expect_power_event(node, 1, "after cache off");

    // Cache on: a cache off started by POWER_CTRL once it ends
    expect_soc(node, 1'b1, 1'b1, "cache off");
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK);
    expect_started(node, CACHE_FLUSHING, 0, "after CACHE_OFF waited for cache on");
    wait_cache_state(node, 1, 0);

    // Cache off: a cache on started by clearing CACHE_OFF once it ends
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waits);
    wait_cache_state(node, 0, 'h5);
    wait_node_active(node);
    expect_soc(node, 1'b0, 1'b1, "cache on");
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET, 0);
    expect_started(node, CACHE_WAKING, 0, "after CACHE_OFF cleared during cache off");
    wait_cache_state(node, 0, 'h5);
    wait_node_active(node);

    // Cache off: CACHE_OFF with its current value and HOLD_ON, no sequence
    expect_soc(node, 1'b0, 1'b1, "cache on");
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET,
                          SP_NODE_POWER_CTRL_CACHE_OFF_MASK | SP_NODE_POWER_CTRL_HOLD_ON_MASK);
    expect_status(node, CACHE_OFF_STATE, 0, "after CACHE_OFF and HOLD_ON waited for cache off");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET,
               SP_NODE_POWER_CTRL_CACHE_OFF_MASK | SP_NODE_POWER_CTRL_HOLD_ON_MASK, "POWER_CTRL");
    expect_power_event(node, 1, "after cache off");

    // Cache on: HOLD_ON cleared, no sequence
    expect_soc(node, 1'b1, 1'b1, "cache off with HOLD_ON");
    write_during_sequence(node, SP_NODE_POWER_CTRL_OFFSET, 0);
    expect_status(node, CACHE_ON, 'h5, "after POWER_CTRL waited for cache on");
    apb_expect(node, SP_NODE_POWER_CTRL_OFFSET, 0, "POWER_CTRL");
    expect_power_event(node, 1, "after cache on");
    wait_node_active(node);
    $display("[%0d] node %0d: writes during cache off and cache on done", cycle, node);

    // Every group back, and no interrupt but the power event
    set_way_groups(node, 'hF, 1);
    stop_random();
    wait_idle();
    apb_read(node, SP_NODE_IRQ_STATUS_OFFSET, irq_status);
    if (irq_status != 0) tb_error($sformatf("node %0d: IRQ_STATUS %h at the end", node, irq_status));
    apb_write(node, SP_NODE_IRQ_ENABLE_OFFSET, 0);
    irq_expected = 0;
  endtask
endclass
