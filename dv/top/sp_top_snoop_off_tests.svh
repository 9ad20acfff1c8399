// Snoop-class messages that are not snoops, at a node whose cache is off

class sp_top_snoop_off_tests extends sp_top_power_write_tests;
  localparam int RESPONDER_QUIET_CYCLES = 200;

  // Put one header on the link into a node from its counter-clockwise neighbour
  static task automatic inject_into(int node, msg_hdr_t header);
    int from = (node + NODES - 1) % NODES;
    int waited = 0;
    sp_top_fault_pkg::link_inject_flit = FLIT_BITS'(header);
    sp_top_fault_pkg::link_inject_class = CLASS_SNP;
    sp_top_fault_pkg::link_inject_name = $sformatf("sp_top_tb.ring.hop[%0d].clockwise", from);
    sp_top_fault_pkg::link_swallow_class = CLASS_SNP;
    sp_top_fault_pkg::link_swallow_name = $sformatf("sp_top_tb.ring.hop[%0d].counter_clockwise",
                                                    from);
    sp_top_fault_pkg::link_swallow_pending = 1;
    sp_top_fault_pkg::link_inject_pending = 1;
    while ((sp_top_fault_pkg::link_inject_pending || sp_top_fault_pkg::link_swallow_pending) &&
           waited < 2000) begin
      tick();
      waited++;
    end
    if (sp_top_fault_pkg::link_inject_pending) fatal("the message was never put on the link");
    if (sp_top_fault_pkg::link_swallow_pending)
      fatal($sformatf("node %0d returned no snoop credit for the message", node));
  endtask

  // Responder events of one node for a line after a cycle, taken or answered
  static function automatic int responder_events(int node, line_addr_t line, bit answer,
                                          longint unsigned since);
    int count = 0;
    foreach (responder_log[i]) begin
      msg_hdr_t header = responder_log[i].header;
      int owner = answer ? int'(header.src_node) : int'(header.dst_node);
      if (responder_log[i].cycle >= since && responder_log[i].answer == answer &&
          header.addr == line && owner == node)
        count++;
    end
    return count;
  endfunction

  // Messages that left a node on the ring for a line after a cycle
  static function automatic int messages_out(int node, line_addr_t line, longint unsigned since);
    int count = 0;
    for (int i = first_at(since); i < ring_log.size(); i++)
    if (!ring_log[i].at_input && ring_log[i].node == node && ring_log[i].header.addr == line)
      count++;
    return count;
  endfunction

  // One message of the snoop class that is not a snoop, taken silently and logged under source 12
  static task automatic off_protocol_error(int node, msg_type_e kind, line_addr_t line, string what);
    msg_hdr_t header = '0;
    longint unsigned since = cycle;
    logic [31:0] answers_before = responder_answers[node];
    int taken;
    header.msg_type = kind;
    header.src_node = 2'((node + NODES - 1) % NODES);
    header.dst_node = 2'(node);
    header.requester = '{io: 1'b0, node: 2'((node + NODES - 1) % NODES)};
    header.home_txn = 7;
    header.addr = line;
    header.state = STATE_I;

    // Turn assertions off until the responder has taken the message, because the ring stop and
    // router checkers flag a type that does not match its class. Verilator ignores the scope of
    // $assertoff, so every checker is off for those few cycles.
    $assertoff;
    inject_into(node, header);
    $display("[%0d] %s (type %h) for line %h put on the link into node %0d", cycle, what, kind,
             line, node);
    for (int i = 0; i < RESPONDER_QUIET_CYCLES && responder_events(node, line, 0, since) == 0; i++)
      tick();
    tick();
    $asserton;

    // Wait well past the longest link delay for anything it might cause
    tick(RESPONDER_QUIET_CYCLES);
    taken = responder_events(node, line, 0, since);
    if (taken != 1)
      tb_error($sformatf("%s: node %0d's responder took %0d messages for line %h, expected 1", what,
                         node, taken, line));
    if (responder_events(node, line, 1, since) != 0)
      tb_error($sformatf("%s: node %0d's responder answered it", what, node));
    if (responder_answers[node] != answers_before)
      tb_error($sformatf("%s: node %0d's responder counted %0d own answers", what, node,
                         responder_answers[node] - answers_before));
    if (messages_out(node, line, since) != 0)
      tb_error($sformatf("%s: node %0d sent %0d messages for line %h", what, node,
                         messages_out(node, line, since), line));
    expect_error(node, ERR_PROTOCOL, sp_node_regs_pkg::SP_NODE_SOURCE_SNOOP, line);
    check_errors(what);
  endtask

  static task automatic test_error_snoop_off();
    import sp_node_regs_pkg::*;
    int node = 0;
    int peer = 2;
    int writer = 3;
    line_addr_t owned = make_line(1, 0, QUIET_SET_FIRST + 1, 4700);
    line_addr_t shared = make_line(1, banks - 1, QUIET_SET_FIRST + 1, 4700);
    line_addr_t stray = make_line(3, 0, QUIET_SET_FIRST + 2, 4700);
    line_addr_t local_lines[$];
    logic [31:0] answers_before;
    longint unsigned since;
    int waited;
    if (!ring_on()) fatal("needs the four-node ring");
    start_complex();
    error_setup();
    responder_log.delete();
    responder_log_on = 1;

    // Leave the filter at node 1 showing node 0 as owner of one line and sharer of another
    issue(peer, 1, CMD_READ, shared);
    wait_idle();
    issue(node, 1, CMD_READ, shared);
    issue(node, 2, CMD_READ, owned);
    wait_idle();

    // Turn the cache off through POWER_CTRL
    $display("[%0d] turning node %0d's cache off", cycle, node);
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK, waited);
    wait_cache_state(node, 1, 0);
    enable_interrupts();

    // Send a defined request type and an undefined code in the snoop class
    off_protocol_error(node, MSG_RD_SHARED, stray, "RdShared in the snoop class");
    off_protocol_error(node, msg_type_e'(5'h1F), stray + line_addr_t'(1),
                       "undefined type in the snoop class");

    // Check that snoops are still answered SnpRsp I without data
    since = cycle;
    answers_before = responder_answers[node];
    issue(peer, 3, CMD_READ, owned);
    issue(writer, 3, CMD_RD_UNIQUE, shared);
    issue(writer, 3, CMD_STORE, shared);
    wait_idle();
    expect_answer("SnpShared with the cache off", owned, node, MSG_SNP_SHARED, STATE_I, 0, since);
    expect_answer("SnpInv with the cache off", shared, node, MSG_SNP_INV, STATE_I, 0, since);
    if (responder_answers[node] - answers_before < 2)
      tb_error($sformatf("node %0d's responder gave %0d own answers to two snoops", node,
                         responder_answers[node] - answers_before));

    // Run the other nodes' traffic to node 0's memory
    for (int n = 1; n < NODES; n++) local_lines.push_back(make_line(node, n % banks,
                                                                    QUIET_SET_FIRST + 2, 4710 + n));
    since = cycle;
    foreach (local_lines[k]) begin
      issue(k + 1, 4, CMD_RD_UNIQUE, local_lines[k]);
      issue(k + 1, 4, CMD_STORE, local_lines[k]);
    end
    wait_idle();
    foreach (local_lines[k]) issue((k + 1) % (MAX_NODES - 1) + 1, 5, CMD_READ, local_lines[k]);
    wait_idle();
    foreach (local_lines[k])
    if (find_event(local_lines[k], MSG_DATA, node, 0, since) < 0)
      tb_error($sformatf("no Data for line %h left home %0d with its cache off", local_lines[k],
                         node));
    check_errors("traffic with the cache off");

    // Turn the cache back on and read through it
    power_write(node, SP_NODE_POWER_CTRL_OFFSET, 0, waited);
    wait_cache_state(node, 0, 'hF);
    wait_node_active(node);
    issue(node, 6, CMD_READ, owned);
    issue(node, 6, CMD_READ, local_lines[0]);
    wait_idle();
    responder_log_on = 0;
    check_errors("reads after cache on");
  endtask
endclass
