// Tests

// ---------------------------------------------------------------------
// Bench control

task automatic tick(int count = 1);
  repeat (count) @(negedge clk);
endtask

// Line of this home with a tag and a filter set
function automatic line_addr_t line_at(int tag, int set);
  /*verilator no_inline_task*/
  line_addr_t line;
  if (LAYOUT) line = (line_addr_t'(tag) << 9) | (line_addr_t'((set >> 6) & 1) << 8);
  else line = (line_addr_t'(tag) << 12) | (line_addr_t'((set >> 6) & 15) << 8);
  return line | (line_addr_t'(home) << HOME_LSB) | line_addr_t'(set & 63);
endfunction

function automatic void default_knobs();
  /*verilator no_inline_task*/
  for (int node = 0; node < NUM_NODES; node++) begin
    victim_mode[node] = VICTIM_REPORT;
    snoop_hold[node] = 0;
    rsp_hold[node] = 0;
    wb_hold[node] = 0;
  end
  for (int agent = 0; agent < AGENTS; agent++) req_hold[agent] = 0;
  victim_report_pct = 70;
  fill_delay_max = 4;
  wb_delay_max = 8;
  snoop_delay_max = 4;
  answer_delay_max = 4;
  wb_entries = LAYOUT ? LAYOUT_WB_ENTRIES : FULL_WB_ENTRIES;
  traffic_on = 0;
  traffic_nodes = RING_EN ? NODE_MASK : (1 << int'(home));
  traffic_io_nodes = RING_EN ? NODE_MASK : (1 << int'(home));
  traffic_pct = 20;
  traffic_io_pct = 5;
  traffic_max_outstanding = 8;
  traffic_hot_pct = 10;
  traffic_io_poison_pct = 0;
  phases_enabled = 0;
  u_memory.hold_reads = 0;
  u_memory.hold_writes = 0;
  u_memory.hold_responses = 0;
endfunction

// Forget everything the nodes and the home held, as a reset of the whole complex does
function automatic void clear_bench();
  /*verilator no_inline_task*/
  for (int agent = 0; agent < AGENTS; agent++) begin
    tracker[agent].delete();
    for (int txn = 0; txn < 128; txn++) by_txn[agent][txn] = null;
    outstanding[agent] = 0;
    reservation_of[agent] = null;
    unreserved_since[agent] = 0;
    req_queue[agent].delete();
    answer_pipe[agent].delete();
  end
  for (int node = 0; node < NUM_NODES; node++) begin
    node_state[node].delete();
    node_data[node].delete();
    node_poison[node].delete();
    wb_buffer[node].delete();
    victim_queue[node].delete();
    wb_sent[node] = '0;
    wb_received[node] = '0;
    rsp_queue[node].delete();
    snoop_pipe[node].delete();
    held_snoops[node].delete();
  end
  raw_rsp_queue.delete();
  unknown_sets.delete();
  req_current = null;
  rsp_current = null;
  requests_at_home.delete();
  wb_on_way.delete();
  mem_read_line.delete();
  foreach (lines[line]) begin
    line_c l;
    l = lines[line];
    l.may = 0;
    l.cert = 0;
    l.owners = 1 << OWNER_NONE;
    l.groups.delete();
    l.reservations.delete();
    l.wb_window = 0;
    l.busy_from = -1;
    new_version(line, memory_data(line), memory_poison(line));
  end
endfunction

task automatic apply_reset(int length);
  /*verilator no_inline_task*/
  @(negedge clk);
  rst = 1'b1;
  repeat (length) @(negedge clk);
  clear_bench();
  rst = 1'b0;
endtask

task automatic wait_done(request_c r, int limit = 20000);
  /*verilator no_inline_task*/
  int waited;
  waited = 0;
  if (r == null) return;
  while (!r.done && waited < limit) begin
    tick();
    waited++;
  end
  if (!r.done)
    fail($sformatf(
         "%s %s line %h not done after %0d cycles",
         agent_name(
             r.agent
         ),
         type_name(
             r.op
         ),
         r.line,
         limit
         ));
endtask

function automatic bit home_quiet();
  return !work_outstanding() && !port.snp_valid && !port.out_valid && !port.read_valid &&
        !port.write_valid && u_memory.busy() == 0;
endfunction

task automatic wait_quiet(int limit = 60000);
  /*verilator no_inline_task*/
  int calm;
  int waited;
  calm   = 0;
  waited = 0;
  while (calm < 100 && waited < limit) begin
    tick();
    waited++;
    calm = home_quiet() ? calm + 1 : 0;
  end
  if (calm < 100) fail($sformatf("home not quiet after %0d cycles", limit));
endtask

// Every node gives up every line, dirty ones by WB
task automatic flush_nodes();
  /*verilator no_inline_task*/
  bit any;
  int rounds;
  rounds = 0;
  do begin
    any = 0;
    for (int node = 0; node < NUM_NODES; node++) begin
      foreach (node_state[node][line]) begin
        if (node_state[node][line] != STATE_I) begin
          any = 1;
          cache_evict(node, line);
        end
      end
    end
    tick(20);
    rounds++;
  end while (any && rounds < 2000);
  wait_quiet();
endtask

// Memory must hold the latest value of every line once the nodes are empty
function automatic void check_memory();
  /*verilator no_inline_task*/
  int checked;
  checked = 0;
  foreach (lines[line]) begin
    version_c current;
    current = lines[line].current();
    checked++;
    if (memory_data(line) != current.data)
      fail($sformatf("memory holds a stale value of line %h", line));
    else if (memory_poison(line) != current.poison)
      fail($sformatf(
           "memory poison of line %h is %b, expected %b", line, memory_poison(line), current.poison
           ));
  end
  note($sformatf("memory holds the latest value of all %0d lines", checked));
endfunction

function automatic void print_stats();
  /*verilator no_inline_task*/
  $display(
      "[%0d] requests %0d, grants %0d, retries %0d (%0d reserved), snoops %0d (%0d stale), filter evictions %0d",
      cycle, stat_requests, stat_grants, stat_retries, stat_reserved_retries, stat_snoops,
      stat_stale_snoops, stat_evictions);
  $display(
      "[%0d] WBs %0d, held snoops %0d, memory reads %0d, writes %0d, victims sent %0d, longest reservation wait %0d",
      cycle, stat_wbs, stat_held_snoops, stat_mem_reads, stat_mem_writes, stat_victims_sent,
      stat_max_reservation_wait);
endfunction

task automatic finish_test();
  /*verilator no_inline_task*/
  traffic_on = 0;
  phases_enabled = 0;
  set_phase(PHASE_STEADY);
  wait_quiet();
  flush_nodes();
  check_memory();
  check_expected_errors(1);
  if (fill_timeouts > 0)
    fail($sformatf("%0d fill phases ended before the inputs were full", fill_timeouts));
  if (u_memory.protocol_errors > 0)
    fail($sformatf("AXI protocol error: %s", u_memory.last_protocol_error));
  print_stats();
  if (errors == 0) $display("PASS %s", report_name);
  else $display("FAIL %s: %s", report_name, first_error);
  $finish;
endtask

// ---------------------------------------------------------------------
// Directed steps

task automatic read_line(int node, line_addr_t line, output request_c r);
  /*verilator no_inline_task*/
  r = cache_read(node, line);
  wait_done(r);
endtask

task automatic write_line(int node, line_addr_t line, output request_c r);
  /*verilator no_inline_task*/
  r = cache_write(node, line);
  wait_done(r);
endtask

task automatic read_once(int node, line_addr_t line, output request_c r);
  /*verilator no_inline_task*/
  r = io_read(node, line);
  wait_done(r);
endtask

task automatic write_io(int node, line_addr_t line, byte_mask_t mask, poison_t poison,
                        output request_c r);
  /*verilator no_inline_task*/
  r = io_write(node, line, random_line(), mask, poison);
  wait_done(r);
endtask

task automatic evict_now(int node, line_addr_t line);
  /*verilator no_inline_task*/
  cache_evict(node, line);
  wait_quiet();
endtask

// A node whose directory word failed writes its copy back although it is not the owner
function automatic void dirty_copy_wb(int node, line_addr_t line, line_data_t data);
  /*verilator no_inline_task*/
  wb_entry_c entry;
  entry = new();
  entry.line = line;
  entry.data = data;
  entry.poison = '0;
  entry.due = cycle;
  wb_buffer[node].push_back(entry);
  set_state(node, line, STATE_I);
endfunction

function automatic void raw_response(msg_type_e msg_type, int node, line_addr_t line);
  /*verilator no_inline_task*/
  message_c m;
  m = new();
  m.raw = 1;
  m.hdr = '0;
  m.hdr.msg_type = msg_type;
  m.hdr.src_node = node_id_t'(node);
  m.hdr.dst_node = home;
  m.hdr.addr = line;
  m.hdr.home_txn = txn_t'(3);
  m.hdr.wb_count = wb_received[node] + 8'd5;
  m.hdr.has_data = 1'b1;
  m.data = random_line();
  raw_rsp_queue.push_back(m);
endfunction

// A message of the wrong class on the request input
function automatic void raw_on_request_input(msg_type_e msg_type, line_addr_t line);
  /*verilator no_inline_task*/
  message_c m;
  m = new();
  m.raw = 1;
  m.hdr = '0;
  m.hdr.msg_type = msg_type;
  m.hdr.src_node = 2'd0;
  m.hdr.dst_node = home;
  m.hdr.addr = line;
  req_queue[0].push_back(m);
endfunction

// Check one directed outcome
function automatic void expect_outcome(string row, request_c r, msg_type_e result, state_e state,
                                       int snooped, bit allow_retry = 0);
  /*verilator no_inline_task*/
  string seen;
  if (r == null) begin
    fail($sformatf("%s: no request was made", row));
    return;
  end
  seen = $sformatf(
      "%s %s, snooped %s, %0d retries",
      type_name(
          r.result
      ),
      state_name(
          r.result_state
      ),
      mask_name(
          r.snooped
      ),
      r.retries
  );
  if (!r.done) fail($sformatf("%s: request not done", row));
  else if (r.result != result || (result == MSG_DATA && r.result_state != state) ||
             r.snooped != snooped || (!allow_retry && r.retries != 0))
    fail($sformatf(
         "%s: saw %s, expected %s %s, snooped %s",
         row,
         seen,
         type_name(
             result
         ),
         state_name(
             state
         ),
         mask_name(
             snooped
         )
         ));
  else $display("[%0d] %s: %s", cycle, row, seen);
endfunction

function automatic void expect_wrote_memory(string row, line_addr_t line, longint since);
  /*verilator no_inline_task*/
  if (!last_mem_write.exists(line) || last_mem_write[line] < since)
    fail($sformatf("%s: no memory write of line %h", row, line));
endfunction

function automatic void expect_no_memory_write(string row, line_addr_t line, longint since);
  /*verilator no_inline_task*/
  if (last_mem_write.exists(line) && last_mem_write[line] >= since)
    fail($sformatf("%s: line %h was written to memory", row, line));
endfunction

// ---------------------------------------------------------------------
// home_table: every row of the home table

task automatic test_table();
  /*verilator no_inline_task*/
  request_c r;
  request_c r2;
  request_c r3;
  line_addr_t x;
  line_addr_t v;
  longint t0;
  int tag;
  tag = 1;

  // H1: RdShared, no holder
  x   = line_at(tag++, 1);
  read_line(0, x, r);
  expect_outcome("H1 RdShared, no entry", r, MSG_DATA, STATE_E, 0);

  // H2: RdShared, sharers without owner
  x = line_at(tag++, 2);
  read_line(0, x, r);
  read_line(1, x, r);
  read_line(2, x, r);
  expect_outcome("H2 RdShared, others present, no owner", r, MSG_DATA, STATE_S, 0);

  // H3: RdShared, another node owns the line
  x = line_at(tag++, 3);
  read_line(0, x, r);
  read_line(1, x, r);
  expect_outcome("H3 RdShared, clean owner answers S", r, MSG_DATA, STATE_S, 'b0001);
  x = line_at(tag++, 3);
  write_line(0, x, r);
  t0 = cycle;
  read_line(1, x, r);
  expect_outcome("H3 RdShared, dirty owner answers S with data", r, MSG_DATA, STATE_S, 'b0001);
  expect_wrote_memory("H3 dirty data written to memory", x, t0);
  x = line_at(tag++, 3);
  victim_mode[0] = VICTIM_LOSE;
  read_line(0, x, r);
  evict_now(0, x);
  victim_mode[0] = VICTIM_REPORT;
  read_line(1, x, r);
  expect_outcome("H3 RdShared, owner dropped the line and answers I", r, MSG_DATA, STATE_E, 'b0001);

  // H4: RdUnique, no holder
  x = line_at(tag++, 4);
  write_line(0, x, r);
  expect_outcome("H4 RdUnique, no entry", r, MSG_DATA, STATE_E, 0);

  // H5: RdUnique, sharers without owner
  x = line_at(tag++, 5);
  read_line(0, x, r);
  read_line(1, x, r);
  write_line(2, x, r);
  expect_outcome("H5 RdUnique, sharers invalidated", r, MSG_DATA, STATE_E, 'b0011);

  // H6: request from the owner
  x = line_at(tag++, 6);
  victim_mode[0] = VICTIM_LOSE;
  read_line(0, x, r);
  evict_now(0, x);
  victim_mode[0] = VICTIM_REPORT;
  read_line(0, x, r);
  expect_outcome("H6 RdShared from the owner, no WB", r, MSG_DATA, STATE_E, 0);
  x = line_at(tag++, 6);
  write_line(0, x, r);
  rsp_hold[0] = 1;
  cache_evict(0, x);
  tick(wb_delay_max + 2);
  r = cache_write(0, x);
  tick(300);
  if (r == null || r.done) fail("H6 RdUnique from the owner finished before its WB arrived");
  rsp_hold[0] = 0;
  wait_done(r);
  expect_outcome("H6 RdUnique from the owner, WB merged", r, MSG_DATA, STATE_M, 0);
  x = line_at(tag++, 6);
  write_line(0, x, r);
  rsp_hold[0] = 1;
  cache_evict(0, x);
  tick(wb_delay_max + 2);
  t0 = cycle;
  r  = cache_read(0, x);
  tick(300);
  if (r == null || r.done) fail("H6 RdShared from the owner finished before its WB arrived");
  rsp_hold[0] = 0;
  wait_done(r);
  expect_outcome("H6 RdShared from the owner, WB merged", r, MSG_DATA, STATE_E, 0);
  expect_wrote_memory("H6 merged WB written to memory", x, t0);

  // H7: RdUnique, another node owns the line
  x = line_at(tag++, 7);
  write_line(0, x, r);
  t0 = cycle;
  write_line(1, x, r);
  expect_outcome("H7 RdUnique, dirty owner", r, MSG_DATA, STATE_M, 'b0001);
  x = line_at(tag++, 7);
  read_line(0, x, r);
  write_line(1, x, r);
  expect_outcome("H7 RdUnique, clean owner", r, MSG_DATA, STATE_E, 'b0001);

  // H8: Upgrade from a sharer
  x = line_at(tag++, 8);
  read_line(0, x, r);
  read_line(1, x, r);
  read_line(2, x, r);
  write_line(1, x, r);
  expect_outcome("H8 Upgrade from a sharer", r, MSG_GRANT_E, STATE_E, 'b0101);

  // H9: Upgrade from a node the filter does not show
  x = line_at(tag++, 9);
  write_line(0, x, r);
  r = new_request(3, x, MSG_UPGRADE);
  r.store_after = 1;
  send_request(r, 0, '0);
  wait_done(r);
  if (r.result == MSG_DATA && (r.result_state == STATE_E || r.result_state == STATE_M) &&
        r.snooped == 'b0001)
    $display(
        "[%0d] H9 Upgrade from a non-sharer: Data %s, snooped %s",
        cycle,
        state_name(
            r.result_state
        ),
        mask_name(
            r.snooped
        )
    );
  else
    fail($sformatf(
         "H9 Upgrade from a non-sharer: saw %s %s, snooped %s",
         type_name(
             r.result
         ),
         state_name(
             r.result_state
         ),
         mask_name(
             r.snooped
         )
         ));

  // H10: RdOnce, no owner
  x = line_at(tag++, 10);
  read_line(0, x, r);
  read_line(1, x, r);
  read_once(2, x, r);
  expect_outcome("H10 RdOnce, sharers only", r, MSG_DATA, STATE_I, 0);

  // H11: RdOnce, an owner
  x = line_at(tag++, 11);
  write_line(0, x, r);
  t0 = cycle;
  read_once(1, x, r);
  expect_outcome("H11 RdOnce, dirty owner", r, MSG_DATA, STATE_I, 'b0001);
  expect_wrote_memory("H11 dirty data written to memory", x, t0);
  x = line_at(tag++, 11);
  read_line(2, x, r);
  read_once(2, x, r);
  expect_outcome("H11 RdOnce, clean owner on the I/O agent's own node", r, MSG_DATA, STATE_I,
                 'b0100);

  // H12: WrFull
  x = line_at(tag++, 12);
  read_line(0, x, r);
  read_line(1, x, r);
  write_io(2, x, '1, '0, r);
  expect_outcome("H12 WrFull, sharers", r, MSG_COMP, STATE_I, 'b0011);
  read_line(3, x, r);
  expect_outcome("H12 read after WrFull", r, MSG_DATA, STATE_E, 0);
  x = line_at(tag++, 12);
  write_line(0, x, r);
  write_io(0, x, '1, '0, r);
  expect_outcome("H12 WrFull, dirty owner on the I/O agent's own node", r, MSG_COMP, STATE_I,
                 'b0001);

  // H13: WrPtl
  x = line_at(tag++, 13);
  write_line(0, x, r);
  write_io(2, x, {{48{1'b0}}, {16{1'b1}}}, '0, r);
  expect_outcome("H13 WrPtl, dirty owner merged", r, MSG_COMP, STATE_I, 'b0001);
  read_line(1, x, r);
  expect_outcome("H13 read after merged WrPtl", r, MSG_DATA, STATE_E, 0);
  x = line_at(tag++, 13);
  read_line(0, x, r);
  read_line(1, x, r);
  write_io(3, x, {{16{1'b1}}, {48{1'b0}}}, '0, r);
  expect_outcome("H13 WrPtl, sharers, masked write", r, MSG_COMP, STATE_I, 'b0011);
  read_line(0, x, r);
  expect_outcome("H13 read after masked WrPtl", r, MSG_DATA, STATE_E, 0);

  // H14 and H20: busy line, victims of a retried request still applied
  x = line_at(tag++, 14);
  v = line_at(tag++, 14);
  write_line(0, x, r);
  read_line(2, v, r);
  victim_mode[2] = VICTIM_QUEUE_ONLY;
  cache_evict(2, v);
  victim_mode[2] = VICTIM_REPORT;
  snoop_hold[0] = 1;
  r = cache_write(1, x);
  tick(40);
  r2 = cache_read(2, x);
  tick(200);
  if (r2 == null || r2.retries == 0) fail("H14 request for a busy line was not retried");
  else $display("[%0d] H14 request for a busy line: %0d retries", cycle, r2.retries);
  release_snoops(0);
  wait_done(r);
  wait_done(r2);
  expect_outcome("H20 snoop response completes the RdUnique", r, MSG_DATA, STATE_M, 'b0001);
  write_line(3, v, r);
  expect_outcome("H14 victim carried by a retried request was applied", r, MSG_DATA, STATE_E, 0);

  // H15: no free home tracker
  u_memory.hold_reads = 1;
  begin
    request_c many[$];
    int retried;
    for (int i = 0; i < HOME_TRACKERS + 8; i++) begin
      request_c one;
      one = cache_read(i % NUM_NODES, line_at(100 + i, 15));
      if (one != null) many.push_back(one);
    end
    tick(400);
    retried = 0;
    foreach (many[i]) if (many[i].retries > 0) retried++;
    u_memory.hold_reads = 0;
    foreach (many[i]) wait_done(many[i]);
    if (retried == 0) fail("H15 no request retried with every home tracker busy");
    else
      $display(
          "[%0d] H15 every home tracker busy: %0d of %0d idle-line requests retried",
          cycle,
          retried,
          many.size()
      );
  end

  // H16: WB from the owner
  x = line_at(tag++, 16);
  write_line(0, x, r);
  t0 = cycle;
  evict_now(0, x);
  expect_wrote_memory("H16 WB from the owner written", x, t0);
  read_line(1, x, r);
  expect_outcome("H16 entry removed by the WB", r, MSG_DATA, STATE_E, 0);

  // H17: WB from a node that is not the owner
  x = line_at(tag++, 17);
  read_line(0, x, r);
  read_line(1, x, r);
  t0 = cycle;
  dirty_copy_wb(1, x, random_line());
  wait_quiet();
  expect_no_memory_write("H17 WB from a non-owner dropped", x, t0);
  write_line(2, x, r);
  expect_outcome("H17 sender no longer present", r, MSG_DATA, STATE_E, 'b0001);

  // H18: WB merged into a tracker that snooped its node
  x = line_at(tag++, 18);
  write_line(0, x, r);
  rsp_hold[0] = 1;
  cache_evict(0, x);
  tick(wb_delay_max + 2);
  r = cache_write(1, x);
  tick(200);
  rsp_hold[0] = 0;
  wait_done(r);
  expect_outcome("H18 WB merged into the RdUnique", r, MSG_DATA, STATE_M, 'b0001);

  // H19: WB for a line held by a writeback slot waits for it
  u_memory.hold_writes = 1;
  x = line_at(tag++, 19);
  for (int i = 0; i < 24; i++) write_line(i % NUM_NODES, line_at(200 + i, 19), r);
  write_line(0, x, r);
  for (int i = 0; i < 24; i++) cache_evict(i % NUM_NODES, line_at(200 + i, 19));
  tick(50);
  cache_evict(0, x);
  tick(50);
  dirty_copy_wb(3, x, random_line());
  tick(300);
  u_memory.hold_writes = 0;
  wait_quiet();
  read_line(2, x, r);
  expect_outcome("H19 WB waited for the slot, then was dropped", r, MSG_DATA, STATE_E, 0);

  // H21: snoop response with no transaction
  x = line_at(tag++, 21);
  expect_error(ERR_PROTOCOL, x, 500);
  raw_response(MSG_SNP_RSP, 2, x);
  wait_quiet();
  $display("[%0d] H21 stray snoop response consumed", cycle);

  // H22: a reserved request takes its set-aside tracker
  x = line_at(tag++, 22);
  write_line(0, x, r);
  snoop_hold[0] = 1;
  r = cache_write(1, x);
  tick(40);
  r2 = cache_read(2, x);
  tick((int'(cfg.retry_limit) + 2) * (int'(cfg.retry_backoff) + 40));
  r3 = cache_read(3, x);
  tick(200);
  release_snoops(0);
  wait_done(r);
  wait_done(r2);
  wait_done(r3);
  if (r2 == null || !r2.reserved) fail("H22 the starved request was not reserved");
  else if (r3 != null && r3.finished < r2.finished)
    fail("H22 a later request was granted ahead of the reservation");
  else $display("[%0d] H22 reserved request granted after %0d retries", cycle, r2.retries);
endtask

// A node writes a line, evicts it and reads it again, and the request reaches the home first
task automatic test_wb_overtaken(int node, string label);
  /*verilator no_inline_task*/
  request_c   r;
  line_addr_t x;
  for (int i = 0; i < 4; i++) begin
    x = line_at(10 + i + wb_overtaken_runs * 4, 2);
    write_line(node, x, r);
    rsp_hold[node] = 1;
    cache_evict(node, x);
    tick(wb_delay_max + 2);
    r = (i % 2) ? cache_write(node, x) : cache_read(node, x);
    tick(200);
    if (r == null || r.done) fail($sformatf("%s request answered before the WB arrived", label));
    rsp_hold[node] = 0;
    wait_done(r);
    expect_outcome($sformatf("%s %s waits for the WB", label, type_name(r.op)), r, MSG_DATA,
                   (i % 2) ? STATE_M : STATE_E, 0);
  end
  wb_overtaken_runs++;
endtask

// ---------------------------------------------------------------------
// home_counterexamples

task automatic test_counterexamples();
  /*verilator no_inline_task*/
  request_c r;
  request_c w;
  request_c flag;
  line_addr_t x;
  line_addr_t y;
  longint t0;

  if (!RING_EN) begin
    test_wb_overtaken(int'(home), "C2 standalone");
    return;
  end

  // C1: a clean victim reported in a request clears only its sender
  x = line_at(1, 30);
  y = line_at(2, 30);
  read_line(0, x, r);
  read_line(1, x, r);
  victim_mode[0] = VICTIM_QUEUE_ONLY;
  cache_evict(0, x);
  victim_mode[0] = VICTIM_REPORT;
  read_line(0, y, r);
  write_line(2, x, r);
  expect_outcome("C1 reported victim cleared, the other sharer invalidated", r, MSG_DATA, STATE_E,
                 'b0010);

  // C3: Comp of a write waits for every snoop response, so a later flag write cannot pass it
  x = line_at(3, 31);
  y = line_at(4, 31);
  read_line(1, x, r);
  read_line(2, x, r);
  snoop_hold[1] = 1;
  w = io_write(3, x, random_line(), '1, '0);
  tick(300);
  if (w.done) fail("C3 Comp sent before the held snoop was answered");
  release_snoops(1);
  wait_done(w);
  expect_outcome("C3 WrFull completes after every snoop response", w, MSG_COMP, STATE_I, 'b0110);
  write_io(3, y, '1, '0, flag);
  read_line(1, y, r);
  read_line(1, x, r);
  expect_outcome("C3 reader sees the data written before the flag", r, MSG_DATA, STATE_E, 0);

  // C4: a sharer that writes its line back after a directory error is dropped from the filter,
  // and its data is not written
  x = line_at(5, 32);
  read_line(0, x, r);
  read_line(1, x, r);
  t0 = cycle;
  dirty_copy_wb(0, x, random_line());
  wait_quiet();
  write_line(2, x, r);
  wait_quiet();
  expect_no_memory_write("C4 WB of a non-owner", x, t0);
  expect_outcome("C4 writer after a sharer's WB invalidates the other sharer only", r, MSG_DATA,
                 STATE_E, 'b0010);

  // C5: that WB is overtaken by the sharer's own next request, which waits for it
  x = line_at(6, 32);
  read_line(0, x, r);
  read_line(1, x, r);
  rsp_hold[0] = 1;
  dirty_copy_wb(0, x, node_data[0][x]);
  tick(wb_delay_max + 2);
  r = cache_read(0, x);
  tick(200);
  if (r == null || r.done) fail("C5 RdShared from a sharer answered before its WB arrived");
  rsp_hold[0] = 0;
  wait_done(r);
  expect_outcome("C5 RdShared from a sharer waits for its WB", r, MSG_DATA, STATE_S, 0);
  write_line(2, x, w);
  expect_outcome("C5 later writer invalidates both sharers", w, MSG_DATA, STATE_E, 'b0011);

  // R4 trace: a request from the owner overtakes its WB
  x = line_at(6, 33);
  write_line(1, x, r);
  rsp_hold[1] = 1;
  cache_evict(1, x);
  tick(wb_delay_max + 2);
  r = cache_read(1, x);
  tick(200);
  rsp_hold[1] = 0;
  wait_done(r);
  expect_outcome("R4 RdShared overtakes its own WB", r, MSG_DATA, STATE_E, 0);

  // P1: two RdShared for one line a few cycles apart see each other at the filter
  for (int offset = 0; offset < 5; offset++) begin
    request_c first;
    request_c second;
    x = line_at(10 + offset, 35);
    req_hold[0] = 1;
    req_hold[1] = 1;
    first = cache_read(0, x);
    second = cache_read(1, x);
    tick(2);
    req_hold[0] = 0;
    tick(1 + offset);
    req_hold[1] = 0;
    wait_done(first);
    wait_done(second);
    if (first.result_state == STATE_E && second.result_state == STATE_E)
      fail($sformatf("P1 offset %0d: both readers granted E", offset));
    else
      $display(
          "[%0d] P1 RdShared %0d cycles apart: node 0 %s after %0d retries, node 1 %s after %0d retries",
          cycle,
          offset + 1,
          state_name(
              first.result_state
          ),
          first.retries,
          state_name(
              second.result_state
          ),
          second.retries
      );
  end

  // P2: the owner's WB arrives while another node's request for the line is in the pipeline
  for (int offset = 0; offset < 8; offset++) begin
    x = line_at(20 + offset, 36);
    write_line(0, x, r);
    rsp_hold[0] = 1;
    cache_evict(0, x);
    tick(wb_delay_max + 2);
    req_hold[1] = 1;
    r = cache_read(1, x);
    tick(2);
    req_hold[1] = 0;
    tick(offset);
    rsp_hold[0] = 0;
    wait_done(r);
    wait_quiet();
    if (r.result != MSG_DATA || r.result_state != STATE_E)
      fail($sformatf("P2 offset %0d: %s %s", offset, type_name(r.result), state_name(r.result_state)
           ));
    else
      $display(
          "[%0d] P2 WB %0d cycles behind the request: Data E, snooped %s",
          cycle,
          offset,
          mask_name(
              r.snooped
          )
      );
  end

  // Crossing Upgrades: the second is retried, answers its held snoop and resends as RdUnique
  x = line_at(7, 34);
  read_line(0, x, r);
  read_line(1, x, r);
  begin
    request_c first;
    request_c second;
    first  = cache_write(0, x);
    second = cache_write(1, x);
    wait_done(first);
    wait_done(second);
    if (first.result == MSG_GRANT_E && second.result == MSG_DATA ||
          second.result == MSG_GRANT_E && first.result == MSG_DATA)
      $display(
          "[%0d] crossing Upgrades: %s then %s",
          cycle,
          type_name(
              first.result
          ),
          type_name(
              second.result
          )
      );
    else if (!(first.result == MSG_DATA && second.result == MSG_DATA))
      fail($sformatf(
           "crossing Upgrades answered %s and %s", type_name(first.result), type_name(second.result)
           ));
  end
endtask

// ---------------------------------------------------------------------
// Random traffic

task automatic setup_random_pool(int sets, int tags, int hot);
  /*verilator no_inline_task*/
  pool.delete();
  hot_pool.delete();
  for (int set = 0; set < sets; set++) begin
    int filter_set;
    filter_set = (set * 37 + 5) % (LAYOUT ? 128 : 1024);
    for (int tag = 0; tag < tags; tag++) pool.push_back(line_at(tag + 1, filter_set));
  end
  for (int i = 0; i < hot; i++) hot_pool.push_back(pool[i]);
endtask

task automatic test_random(int length);
  /*verilator no_inline_task*/
  setup_random_pool(4, 24, 4);

  // Stress: short backoff, early reservations, lost victims and two crowded filter sets
  if ($test$plusargs("stress")) begin
    cfg.retry_limit   = 4'd1;
    cfg.retry_backoff = 8'd2;
    setup_random_pool(2, 90, 6);
    traffic_hot_pct  = 30;
    fill_delay_max   = 12;
    snoop_delay_max  = 10;
    answer_delay_max = 10;
    victim_mode[1]   = VICTIM_QUEUE_ONLY;
    victim_mode[2]   = VICTIM_LOSE;
    victim_mode[3]   = VICTIM_LOSE;
    note(
        "stress settings: retry limit 1, backoff 2, lost victims at nodes 2 and 3, 180 lines in 2 sets");
  end
  traffic_on = 1;
  phases_enabled = 1;
  set_phase(PHASE_RANDOM);
  for (int slice = 0; slice < length / 1000; slice++) begin
    tick(1000);
    if (slice % 5 == 4)
      note($sformatf(
           "%0d requests, %0d grants, %0d retries, %0d snoops, %0d WBs",
           stat_requests,
           stat_grants,
           stat_retries,
           stat_snoops,
           stat_wbs
           ));
    if (errors > 0) break;
  end
endtask

// ---------------------------------------------------------------------
// home_reserve: three nodes contend for one line while the starved node misses elsewhere

task automatic test_reserve();
  /*verilator no_inline_task*/
  line_addr_t hot;
  request_c starved;
  int attempts;
  hot = line_at(1, 40);
  snoop_delay_max = 30;
  pool.delete();
  for (int tag = 2; tag < 18; tag++) pool.push_back(line_at(tag, 41));
  attempts = 0;
  starved  = null;
  for (int round = 0; round < 6000 && attempts < 12; round++) begin
    // Nodes 2 and 3 keep the line busy
    for (int node = 2; node < 4; node++) begin
      if (!cache_busy(node, hot)) begin
        if (state_of(node, hot) == STATE_I || chance(50)) void'(cache_write(node, hot));
        else cache_evict(node, hot);
      end
    end

    // Node 1 misses elsewhere and wants the hot line
    if (chance(30)) void'(cache_read(1, pool[$urandom_range(pool.size()-1, 0)]));
    if (chance(10)) cache_evict(1, pool[$urandom_range(pool.size()-1, 0)]);
    if (starved == null || starved.done) begin
      if (starved != null && starved.done) begin
        attempts++;
        note($sformatf(
             "node 1 granted the hot line after %0d retries (reserved %0b)",
             starved.retries,
             starved.reserved
             ));
        cache_evict(1, hot);
      end
      starved = cache_write(1, hot);
    end
    tick();
    if (errors > 0) break;
  end
  wait_done(starved);
  if (stat_reserved_retries == 0) fail("no reservation was taken on the hot line");
  if (attempts == 0) fail("node 1 never got the hot line");
  $display(
      "[%0d] node 1 got the hot line %0d times, %0d reserved Retries, longest wait %0d transactions",
      cycle, attempts, stat_reserved_retries, stat_max_reservation_wait);
endtask

// ---------------------------------------------------------------------
// home_filter: exact clean victims, then lost ones

task automatic test_filter();
  /*verilator no_inline_task*/
  int set;
  int evictions_exact;
  int stale_exact;
  set = 50;
  pool.delete();
  for (int tag = 1; tag <= 40; tag++) pool.push_back(line_at(tag, set));

  // Clean victims carried by the miss that evicts them
  victim_report_pct = 100;
  for (int round = 0; round < 8000; round++) begin
    for (int node = 0; node < NUM_NODES; node++) begin
      if (outstanding[node] < 4 && chance(30)) void'(cache_read(node, pool[$urandom_range(39, 0)]));
    end
    tick();
  end
  wait_quiet();
  evictions_exact = stat_evictions;
  stale_exact = stat_stale_snoops;
  $display(
      "[%0d] exact phase: %0d requests, %0d snoops, %0d to nodes holding nothing, %0d filter evictions",
      cycle, stat_requests, stat_snoops, stale_exact, evictions_exact);
  $display("[%0d] %0d of %0d victim addresses reached the home while their line was active", cycle,
           stat_victims_busy, stat_victims_sent);
  if (evictions_exact != 0 && stat_victims_busy == 0)
    fail("filter evictions while every clean victim was reported");
  if (stale_exact > stat_victims_busy)
    fail("more snoops to empty nodes than victim addresses the home could ignore");

  // Lost victims leave stale entries until the set and its overflow are full, and writes give
  // the evictions dirty lines and WBs to merge
  for (int node = 0; node < NUM_NODES; node++) victim_mode[node] = VICTIM_LOSE;
  for (int tag = 41; tag <= 120; tag++) pool.push_back(line_at(tag, set));
  for (int round = 0; round < 20000; round++) begin
    for (int node = 0; node < NUM_NODES; node++) begin
      line_addr_t line;
      line = pool[$urandom_range(pool.size()-1, 0)];
      if (outstanding[node] >= 4 || !chance(30)) continue;
      if (chance(75)) void'(cache_read(node, line));
      else void'(cache_write(node, line));
    end
    tick();
    if (errors > 0) break;
  end
  wait_quiet();
  $display("[%0d] lossy phase: %0d filter evictions, %0d stale snoops", cycle,
           stat_evictions - evictions_exact, stat_stale_snoops - stale_exact);
  if (stat_evictions == evictions_exact)
    fail("no filter eviction with more lines than the filter set");
  for (int node = 0; node < NUM_NODES; node++) victim_mode[node] = VICTIM_REPORT;
endtask

// ---------------------------------------------------------------------
// home_wb_merge: the request overtakes the node's own WB

task automatic test_wb_merge();
  /*verilator no_inline_task*/
  request_c r;
  for (int i = 0; i < 16; i++) begin
    line_addr_t x;
    int node;
    bit unique_read;
    x = line_at(1 + i, 60 + i % 3);
    node = i % NUM_NODES;
    unique_read = i % 2;
    write_line(node, x, r);
    rsp_hold[node] = 1;
    cache_evict(node, x);
    tick(wb_delay_max + 2);
    r = unique_read ? cache_write(node, x) : cache_read(node, x);
    tick(50 + $urandom_range(150, 0));
    if (r == null || r.done)
      fail($sformatf("request from node %0d for line %h answered before its WB arrived", node, x));
    rsp_hold[node] = 0;
    wait_done(r);
    expect_outcome($sformatf("R4 %s after WB, node %0d", unique_read ? "RdUnique" : "RdShared", node
                   ), r, MSG_DATA, unique_read ? STATE_M : STATE_E, 0);
    // Another node reads the merged value
    read_line((node + 1) % NUM_NODES, x, r);
  end
endtask

// ---------------------------------------------------------------------
// home_io

task automatic test_io();
  /*verilator no_inline_task*/
  request_c   r;
  request_c   w;
  line_addr_t x;

  // R1: partial write to a line shared by two nodes
  x = line_at(1, 70);
  read_line(1, x, r);
  read_line(2, x, r);
  snoop_hold[2] = 1;
  w = io_write(3, x, random_line(), {{60{1'b0}}, 4'b1111}, '0);
  tick(300);
  if (w.done) fail("R1 Comp before every snoop response");
  release_snoops(2);
  wait_done(w);
  expect_outcome("R1 WrPtl invalidates both sharers", w, MSG_COMP, STATE_I, 'b0110);
  read_line(1, x, r);
  expect_outcome("R1 node 1 reads the merged line", r, MSG_DATA, STATE_E, 0);
  read_line(2, x, r);
  expect_outcome("R1 node 2 reads the merged line", r, MSG_DATA, STATE_S, 'b0010);

  // Partial write to a line owned dirty by another node
  x = line_at(2, 70);
  write_line(0, x, r);
  write_io(3, x, {{32{1'b0}}, {16{1'b1}}, {16{1'b0}}}, 2'b01, w);
  expect_outcome("WrPtl merged into the owner's dirty line", w, MSG_COMP, STATE_I, 'b0001);
  read_line(2, x, r);
  expect_outcome("read of the merged line", r, MSG_DATA, STATE_E, 0);

  // Full write over a dirty owner, RdOnce of a shared and an owned line
  x = line_at(3, 70);
  write_line(1, x, r);
  write_io(0, x, '1, '0, w);
  expect_outcome("WrFull over a dirty owner", w, MSG_COMP, STATE_I, 'b0010);
  read_once(2, x, r);
  expect_outcome("RdOnce after WrFull", r, MSG_DATA, STATE_I, 0);
  write_line(3, x, r);
  read_once(3, x, r);
  expect_outcome("RdOnce snoops its own node's cache", r, MSG_DATA, STATE_I, 'b1000);

  // I/O-heavy random traffic with poison
  setup_random_pool(2, 12, 2);
  traffic_pct = 10;
  traffic_io_pct = 40;
  traffic_io_poison_pct = 20;
  traffic_on = 1;
  phases_enabled = 1;
  set_phase(PHASE_RANDOM);
  tick(12000);
endtask

// ---------------------------------------------------------------------
// home_errors

task automatic test_errors();
  /*verilator no_inline_task*/
  request_c   r;
  line_addr_t x;

  // Memory read error returns poisoned Data with error
  x = line_at(1, 80);
  u_memory.read_error[memory_line(x)] = 1;
  expect_error(ERR_MEM_READ, x, 2000);
  read_line(0, x, r);
  if (r == null || !r.result_error || r.result_poison != '1)
    fail("memory read error not returned as poisoned Data with error");
  else $display("[%0d] memory read error returned as Data with error and poison", cycle);
  evict_now(0, x);
  expect_error(ERR_MEM_READ, x, 2000);
  read_once(1, x, r);
  if (r == null || !r.result_error || r.result_poison != '1)
    fail("memory read error not returned to RdOnce as poisoned Data with error");
  u_memory.read_error.delete();
  // Poisoned data written by I/O and carried through a dirty owner and a WB
  x = line_at(2, 80);
  write_io(0, x, {{32{1'b0}}, {32{1'b1}}}, 2'b01, r);
  read_line(1, x, r);
  if (r.result_poison != 2'b01) fail("poison written by I/O not returned");
  write_line(1, x, r);
  evict_now(1, x);
  read_line(2, x, r);
  if (r.result_poison != 2'b01) fail("poison lost through a WB");
  else $display("[%0d] poison kept through I/O write, owner and WB", cycle);

  // Memory write error is logged
  x = line_at(3, 80);
  u_memory.write_error[memory_line(x)] = 1;
  write_line(0, x, r);
  expect_error(ERR_MEM_WRITE, x, 2000);
  evict_now(0, x);
  tick(100);
  u_memory.write_error.delete();
  new_version(x, memory_data(x), memory_poison(x));
  $display("[%0d] memory write error logged", cycle);

  // Unexpected messages are logged and consumed
  x = line_at(4, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  raw_response(MSG_SNP_RSP, 1, x);
  wait_quiet();
  x = line_at(5, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  raw_response(MSG_DATA, 2, x);
  wait_quiet();
  x = line_at(6, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  r = raw_request(0, MSG_RD_ONCE, x);
  wait_done(r);
  x = line_at(7, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  r = raw_request(1, MSG_WR_FULL, x);
  wait_done(r);
  x = line_at(8, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  r = raw_request(NUM_NODES + 2, MSG_RD_SHARED, x);
  wait_done(r);
  x = line_at(11, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  raw_on_request_input(MSG_SNP_SHARED, x);
  wait_quiet();
  x = line_at(12, 80);
  expect_error(ERR_PROTOCOL, x, 500);
  raw_response(MSG_WB, 3, x);
  wait_quiet();
  if (RING_EN) begin
    x = line_at(9, 80) ^ (line_addr_t'(1) << HOME_LSB);
    expect_error(ERR_PROTOCOL, x, 500);
    r = raw_request(3, MSG_RD_SHARED, x);
    wait_done(r);
  end
  wait_quiet();
  $display("[%0d] unexpected messages logged and consumed", cycle);

  // Normal traffic afterwards
  read_line(0, line_at(10, 80), r);
  expect_outcome("read after the errors", r, MSG_DATA, STATE_E, 0);
endtask

// ---------------------------------------------------------------------
// home_filter_errors: corrected and uncorrectable filter entries

// Copy a filter row into filter_row_seen, flipping one stored bit first unless bit_index is negative
task automatic access_filter_row(int set, int bit_index);
  /*verilator no_inline_task*/
  filter_access_set = set;
  filter_flip_bit   = bit_index;
  filter_access_count++;
  tick();
endtask

// Place a line in an empty filter set and find the bits its entry changed
task automatic entry_bits(int set, string label, logic [FILTER_ROW_BITS-1:0] previous,
                          output int low, output int high);
  /*verilator no_inline_task*/
  logic [FILTER_ROW_BITS-1:0] changed;
  wait_quiet();
  access_filter_row(set, -1);
  changed = previous ^ filter_row_seen;
  low = -1;
  high = -1;
  for (int i = 0; i < FILTER_ROW_BITS; i++) begin
    if (changed[i]) begin
      if (low < 0) low = i;
      high = i;
    end
  end
  if (low < 0) fail($sformatf("%s: no filter entry stored in set %0d", label, set));
endtask

// Width of one stored filter entry with its SECDED check bits
function automatic int entry_code_bits();
  /*verilator no_inline_task*/
  int data_bits;
  int check_bits;
  data_bits  = (LAYOUT ? 31 : 28) + NUM_NODES + 1 + $clog2(NUM_NODES);
  check_bits = 1;
  while ((1 << check_bits) < data_bits + check_bits + 1) check_bits++;
  return data_bits + check_bits + 1;
endfunction

task automatic test_filter_errors();
  /*verilator no_inline_task*/
  request_c r;
  line_addr_t x;
  line_addr_t y;
  logic [FILTER_ROW_BITS-1:0] previous;
  logic [FILTER_ROW_BITS-1:0] stored;
  logic [FILTER_ROW_BITS-1:0] entry_mask;
  int low;
  int high;
  int set;
  if (!RING_EN) begin
    fail("home_filter_errors needs the filter of the ring build");
    return;
  end
  entry_mask = (FILTER_ROW_BITS'(1) << entry_code_bits()) - 1;

  // Single-bit error at every bit of the first way's entry
  for (int position = 0; position < entry_code_bits(); position++) begin
    string label;
    set = 8 + position;
    x = line_at(1, set);
    label = $sformatf("CE bit %0d", position);
    access_filter_row(set, -1);
    if (filter_row_seen != '0) fail($sformatf("%s: filter set %0d not empty", label, set));
    previous = filter_row_seen;
    read_line(0, x, r);
    read_line(1, x, r);
    expect_outcome($sformatf("%s: node 1 shares the line", label), r, MSG_DATA, STATE_S, 'b0001);
    entry_bits(set, label, previous, low, high);
    if (high >= entry_code_bits())
      fail($sformatf("%s: entry bits %0d to %0d are not in the first way", label, low, high));
    access_filter_row(set, position);
    $display("[%0d] %s: flipped bit %0d of set %0d (entry changed bits %0d to %0d)", cycle, label,
             position, set, low, high);
    expect_error(ERR_FILTER_CE, x, 2000);
    write_line(2, x, r);
    expect_outcome($sformatf("%s: RdUnique from node 2 invalidates both sharers", label), r,
                   MSG_DATA, STATE_E, 'b0011);
    wait_quiet();
    check_expected_errors(0);
  end

  // Single-bit error at every bit of the second way's entry, which shows a dirty owner
  for (int position = 0; position < entry_code_bits(); position++) begin
    string  label;
    longint since;
    set = 8 + position;
    x = line_at(2, set);
    label = $sformatf("CE owner bit %0d", position);
    access_filter_row(set, -1);
    previous = filter_row_seen;
    write_line(0, x, r);
    entry_bits(set, label, previous, low, high);
    if (low < entry_code_bits() || high >= 2 * entry_code_bits())
      fail($sformatf("%s: entry bits %0d to %0d are not in the second way", label, low, high));
    access_filter_row(set, entry_code_bits() + position);
    expect_error(ERR_FILTER_CE, x, 2000);
    since = cycle;
    read_line(3, x, r);
    expect_outcome($sformatf("%s: RdShared from node 3 snoops the owner", label), r, MSG_DATA,
                   STATE_S, 'b0001);
    expect_wrote_memory(label, x, since);
    wait_quiet();
    check_expected_errors(0);
  end

  // Single-bit error found by a lookup of another line, and the row written back corrected
  set = 80;
  x   = line_at(1, set);
  y   = line_at(2, set);
  read_line(0, x, r);
  read_line(1, x, r);
  wait_quiet();
  access_filter_row(set, -1);
  stored = filter_row_seen;
  access_filter_row(set, 20);
  expect_error(ERR_FILTER_CE, y, 2000);
  read_line(2, y, r);
  expect_outcome("CE other line: RdShared from node 2", r, MSG_DATA, STATE_E, 0);
  wait_quiet();
  check_expected_errors(0);
  access_filter_row(set, -1);
  if (((filter_row_seen ^ stored) & entry_mask) != '0)
    fail("CE other line: the corrected entry was not written back");
  else $display("[%0d] CE other line: entry of line %h written back corrected", cycle, x);
  write_line(3, x, r);
  expect_outcome("CE other line: RdUnique from node 3, no further error", r, MSG_DATA, STATE_E,
                 'b0011);

  // Double-bit error in the entry of a dirty line, found by a lookup of another line
  set = 100;
  x   = line_at(1, set);
  y   = line_at(2, set);
  access_filter_row(set, -1);
  previous = filter_row_seen;
  write_line(0, x, r);
  expect_outcome("UE: node 0 writes line x", r, MSG_DATA, STATE_E, 0);
  entry_bits(set, "UE", previous, low, high);
  access_filter_row(set, low);
  access_filter_row(set, low + 1);
  $display("[%0d] UE: flipped bits %0d and %0d of set %0d", cycle, low, low + 1, set);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, y, 2000);

  // Node 3 holds back its snoop response, and the grant must wait for it
  snoop_hold[3] = 1;
  r = cache_write(2, y);
  tick(300);
  if (r == null || r.done) fail("UE: RdUnique granted before node 3 answered its snoop");
  release_snoops(3);
  wait_done(r);
  expect_outcome("UE: RdUnique from node 2 for line y snoops every other node", r, MSG_DATA,
                 STATE_E, 'b1011);
  wait_quiet();
  check_expected_errors(0);

  // Line x lost its entry, and its dirty data must come from node 0
  read_line(3, x, r);
  expect_outcome("UE: RdShared from node 3 for line x snoops every other node", r, MSG_DATA,
                 STATE_S, 'b0111);
  read_line(1, x, r);
  expect_outcome("UE: the new entry of line x is exact", r, MSG_DATA, STATE_S, 0);
  y = line_at(3, set);
  write_line(1, y, r);
  expect_outcome("UE: RdUnique from node 1 for a third line of the set", r, MSG_DATA, STATE_E,
                 'b1101);

  // Double-bit error, then the owner's WB finds no entry and must reach memory
  set = 102;
  x   = line_at(1, set);
  y   = line_at(2, set);
  access_filter_row(set, -1);
  previous = filter_row_seen;
  write_line(0, x, r);
  entry_bits(set, "UE WB", previous, low, high);
  access_filter_row(set, low + 4);
  access_filter_row(set, high - 2);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, y, 2000);
  read_line(2, y, r);
  expect_outcome("UE WB: RdShared from node 2 for line y snoops every other node", r, MSG_DATA,
                 STATE_E, 'b1011);
  begin
    longint since;
    since = cycle;
    evict_now(0, x);
    expect_wrote_memory("UE WB: WB of line x without an entry", x, since);
  end
  read_line(3, x, r);
  expect_outcome("UE WB: RdShared from node 3 for line x reads the written value", r, MSG_DATA,
                 STATE_E, 'b0111);

  // Uncorrectable and correctable entries in one row report the uncorrectable one
  set = 103;
  x   = line_at(1, set);
  y   = line_at(2, set);
  read_line(0, x, r);
  access_filter_row(set, -1);
  previous = filter_row_seen;
  read_line(1, y, r);
  entry_bits(set, "UE and CE", previous, low, high);
  access_filter_row(set, low + 1);
  access_filter_row(set, 3);
  access_filter_row(set, 5);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, y, 2000);
  write_line(2, y, r);
  expect_outcome("UE and CE: RdUnique from node 2 for line y", r, MSG_DATA, STATE_E, 'b0010);

  // RdOnce in an unknown set snoops every node and keeps the sharers that answered S
  set = 121;
  x   = line_at(1, set);
  read_line(0, x, r);
  read_line(1, x, r);
  wait_quiet();
  access_filter_row(set, 9);
  access_filter_row(set, 30);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  read_once(2, x, r);
  expect_outcome("UE RdOnce: RdOnce from node 2 snoops every node", r, MSG_DATA, STATE_I, 'b1111);
  write_line(3, x, r);
  expect_outcome("UE RdOnce: the sharers stay in the entry", r, MSG_DATA, STATE_E, 'b0011);

  // RdOnce in an unknown set takes the dirty data of its owner
  set = 122;
  x   = line_at(1, set);
  write_line(0, x, r);
  wait_quiet();
  access_filter_row(set, 12);
  access_filter_row(set, 13);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  read_once(3, x, r);
  expect_outcome("UE RdOnce dirty: RdOnce from node 3 snoops every node", r, MSG_DATA, STATE_I,
                 'b1111);
  read_line(1, x, r);
  expect_outcome("UE RdOnce dirty: node 0 stays a sharer", r, MSG_DATA, STATE_S, 0);

  // WrPtl in an unknown set invalidates every node, and the line is left without an entry
  set = 123;
  x   = line_at(1, set);
  write_line(0, x, r);
  wait_quiet();
  access_filter_row(set, 1);
  access_filter_row(set, 40);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  write_io(1, x, {{48{1'b0}}, {16{1'b1}}}, '0, r);
  expect_outcome("UE WrPtl: WrPtl from node 1 invalidates every node", r, MSG_COMP, STATE_I,
                 'b1111);
  read_line(2, x, r);
  expect_outcome("UE WrPtl: RdShared from node 2 snoops every other node", r, MSG_DATA, STATE_E,
                 'b1011);

  // Upgrade in an unknown set is served as RdUnique
  set = 124;
  x   = line_at(1, set);
  read_line(0, x, r);
  read_line(1, x, r);
  wait_quiet();
  access_filter_row(set, 17);
  access_filter_row(set, 25);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  write_line(1, x, r);
  expect_outcome("UE Upgrade: Upgrade from node 1 snoops every other node", r, MSG_DATA, STATE_E,
                 'b1101);

  // A lookup right behind the one that found a corrected entry sees the corrected row
  set = 125;
  x   = line_at(1, set);
  y   = line_at(2, set);
  read_line(0, x, r);
  read_line(1, x, r);
  wait_quiet();
  access_filter_row(set, 22);
  expect_error(ERR_FILTER_CE, y, 2000);
  back_to_back(2, y, 0, 3, x, 1, "CE back to back", 0, 'b0011);

  // A lookup right behind the one that found an uncorrectable entry sees the unknown set
  set = 126;
  x   = line_at(1, set);
  y   = line_at(2, set);
  write_line(0, x, r);
  wait_quiet();
  access_filter_row(set, 6);
  access_filter_row(set, 19);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, y, 2000);
  back_to_back(2, y, 1, 3, x, 0, "UE back to back", 'b1011, 'b0111);

  // The owner's WB finds the uncorrectable entry itself, and its data must reach memory
  set = 127;
  x   = line_at(1, set);
  write_line(0, x, r);
  wait_quiet();
  access_filter_row(set, 10);
  access_filter_row(set, 35);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  begin
    longint since;
    since = cycle;
    evict_now(0, x);
    expect_wrote_memory("UE in WB lookup: WB of line x", x, since);
  end
  wait_quiet();
  check_expected_errors(0);
  read_line(2, x, r);
  expect_outcome("UE in WB lookup: RdShared from node 2 snoops every other node", r, MSG_DATA,
                 STATE_E, 'b1011);

  // A clean victim finds the uncorrectable entry
  set = 99;
  x   = line_at(1, set);
  read_line(0, x, r);
  wait_quiet();
  access_filter_row(set, 3);
  access_filter_row(set, 4);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  victim_mode[0] = VICTIM_REPORT;
  cache_evict(0, x);
  tick(20);
  read_line(0, line_at(5, 98), r);
  wait_quiet();
  check_expected_errors(0);
  read_line(3, x, r);
  expect_outcome("UE in victim lookup: RdShared from node 3 snoops every other node", r, MSG_DATA,
                 STATE_E, 'b0111);

  // Single-bit error in higher ways of a full set
  set = 60;
  for (int way = 0; way < 64; way++) begin
    x = line_at(1 + way, set);
    access_filter_row(set, -1);
    previous = filter_row_seen;
    read_line(0, x, r);
    read_line(1, x, r);
    if (way % 21 == 0 || way == 63) begin
      string label;
      label = $sformatf("CE way %0d", way);
      entry_bits(set, label, previous, low, high);
      access_filter_row(set, (low + high) / 2);
      $display("[%0d] %s: flipped bit %0d of set %0d", cycle, label, (low + high) / 2, set);
      expect_error(ERR_FILTER_CE, x, 2000);
      write_line(2, x, r);
      expect_outcome($sformatf("%s: RdUnique from node 2 invalidates both sharers", label), r,
                     MSG_DATA, STATE_E, 'b0011);
      wait_quiet();
      check_expected_errors(0);
    end
  end

  // Double-bit errors at spread bit pairs, one set each
  for (int round = 0; round < 16; round++) begin
    string label;
    int first;
    int second;
    set = 104 + round;
    x = line_at(1, set);
    first = (round * 7) % entry_code_bits();
    second = (first + 1 + round * 3) % entry_code_bits();
    label = $sformatf("UE bits %0d and %0d", first, second);
    read_line(0, x, r);
    wait_quiet();
    access_filter_row(set, first);
    access_filter_row(set, second);
    model_entry_lost(x);
    expect_error(ERR_FILTER_UE, x, 2000);
    write_line(3, x, r);
    expect_outcome($sformatf("%s: RdUnique from node 3 snoops every other node", label), r,
                   MSG_DATA, STATE_E, 'b0111);
    wait_quiet();
    check_expected_errors(0);
  end

  // Double-bit error, then the owner's own request overtakes its WB
  set = 101;
  x   = line_at(1, set);
  access_filter_row(set, -1);
  previous = filter_row_seen;
  write_line(1, x, r);
  entry_bits(set, "UE own WB", previous, low, high);
  access_filter_row(set, low);
  access_filter_row(set, high);
  model_entry_lost(x);
  expect_error(ERR_FILTER_UE, x, 2000);
  rsp_hold[1] = 1;
  cache_evict(1, x);
  tick(wb_delay_max + 2);
  r = cache_write(1, x);
  tick(300);
  if (r == null || r.done) fail("UE own WB: RdUnique granted before its WB arrived");
  rsp_hold[1] = 0;
  wait_done(r);
  expect_outcome("UE own WB: RdUnique from node 1 waits for its WB", r, MSG_DATA, STATE_M, 'b1101);
  wait_quiet();
  check_expected_errors(0);

  // Only the sets that met an uncorrectable entry are unknown
  check_unknown_sets("unknown sets", 90);

  // Reset clears the unknown sets
  flush_nodes();
  apply_reset(10);
  tick(5);
  $display("[%0d] reset", cycle);
  check_unknown_sets("after reset", 91);
endtask

// A second request is taken as soon as the first one has reached the home
task automatic back_to_back(int first_node, line_addr_t first_line, bit first_unique,
                            int second_node, line_addr_t second_line, bit second_unique,
                            string label, int first_snooped, int second_snooped);
  /*verilator no_inline_task*/
  request_c first;
  request_c second;
  int waited;
  first  = first_unique ? cache_write(first_node, first_line) : cache_read(first_node, first_line);
  waited = 0;
  while (first != null && !first.in_home && !first.done && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  second = second_unique ? cache_write(second_node, second_line) :
      cache_read(second_node, second_line);
  wait_done(first);
  wait_done(second);
  expect_outcome($sformatf("%s: first request", label), first, MSG_DATA,
                 first_snooped != 0 && !first_unique ? STATE_S : STATE_E, first_snooped);
  if (second != null && first != null)
    $display(
        "[%0d] %s: second request sent %0d cycles after the first",
        cycle,
        label,
        second.sent - first.sent
    );
  expect_outcome($sformatf("%s: second request", label), second, MSG_DATA,
                 second_snooped != 0 && !second_unique ? STATE_S : STATE_E, second_snooped);
  wait_quiet();
  check_expected_errors(0);
endtask

// A line without an entry is read in every set, and only unknown sets snoop the other nodes
task automatic check_unknown_sets(string label, int tag);
  /*verilator no_inline_task*/
  request_c r;
  int unknown;
  unknown = 0;
  for (int set = 0; set < cfg_filter_sets(SIZE); set++) begin
    read_line(0, line_at(tag, set), r);
    if (unknown_sets.exists(set)) unknown++;
    if (r == null || !r.done || r.result != MSG_DATA || r.snooped != (unknown_sets.exists(
            set
        ) ? 'b1110 : 0))
      expect_outcome($sformatf("%s: set %0d", label, set), r, MSG_DATA, STATE_E,
                     unknown_sets.exists(set) ? 'b1110 : 0);
  end
  $display("[%0d] %s: %0d sets snoop every other node for a line without an entry, %0d do not",
           cycle, label, unknown, cfg_filter_sets(SIZE) - unknown);
endtask

// ---------------------------------------------------------------------
// home_reset: reset in mid-traffic, then a request in the first cycle after it

task automatic test_reset();
  /*verilator no_inline_task*/
  request_c r;
  line_addr_t x;
  int node;
  node = RING_EN ? 0 : int'(home);
  setup_random_pool(3, 20, 3);
  traffic_on = 1;
  phases_enabled = 1;
  set_phase(PHASE_RANDOM);
  for (int round = 0; round < 3; round++) begin
    tick(2500 + $urandom_range(1000, 0));
    note($sformatf("reset %0d in mid-traffic", round));
    traffic_on = 0;
    @(negedge clk);
    rst = 1'b1;
    tick(2);
    clear_bench();
    set_phase(PHASE_RANDOM);

    // Offer a request through reset, so it is there in the first cycle after it
    x = line_at(90 + round, 90);
    r = cache_read(node, x);
    req_current = req_queue[node].pop_front();
    reset_request = r;
    release_check = 1;
    present_in_reset = 1;
    tick(8);
    rst = 1'b0;
    tick(1);
    present_in_reset = 0;
    wait_done(r);
    expect_outcome($sformatf("request in the first cycle after reset %0d", round), r, MSG_DATA,
                   STATE_E, 0, 1);
    traffic_on = 1;
  end
  tick(3000);
endtask

// ---------------------------------------------------------------------
// home_standalone: no filter, the cache may own every line

task automatic test_standalone();
  /*verilator no_inline_task*/
  request_c r;
  request_c w;
  line_addr_t x;
  int node;
  node = int'(home);

  x = line_at(1, 1);
  read_line(node, x, r);
  expect_outcome("standalone RdShared", r, MSG_DATA, STATE_E, 0);
  write_line(node, x, r);
  x = line_at(2, 1);
  write_line(node, x, r);
  expect_outcome("standalone RdUnique", r, MSG_DATA, STATE_E, 0);

  // RdOnce snoops the cache, then an Upgrade from the S copy
  read_once(node, x, r);
  expect_outcome("standalone RdOnce snoops the cache", r, MSG_DATA, STATE_I, 1 << node);
  write_line(node, x, r);
  expect_outcome("standalone Upgrade", r, MSG_GRANT_E, STATE_E, 0);

  // Writes invalidate the cache
  write_io(node, x, {{32{1'b1}}, {32{1'b0}}}, '0, w);
  expect_outcome("standalone WrPtl", w, MSG_COMP, STATE_I, 1 << node);
  read_line(node, x, r);
  write_io(node, x, '1, '0, w);
  expect_outcome("standalone WrFull", w, MSG_COMP, STATE_I, 1 << node);
  read_once(node, x, r);
  expect_outcome("standalone RdOnce of an uncached line", r, MSG_DATA, STATE_I, 1 << node);

  // C2: a read overtakes the cache's own WB
  test_wb_overtaken(node, "C2 standalone");

  // Random traffic on lines of every home bit
  pool.delete();
  hot_pool.delete();
  for (int tag = 1; tag < 40; tag++)
    pool.push_back(line_at(tag, tag % 5) ^ (line_addr_t'(tag % 4) << HOME_LSB));
  hot_pool.push_back(pool[0]);
  traffic_on = 1;
  traffic_io_pct = 15;
  phases_enabled = 1;
  set_phase(PHASE_RANDOM);
  tick(15000);
endtask

// ---------------------------------------------------------------------
// Start

initial begin
  int length;
  rst = 1'b1;
  test_enable = $test$plusargs("test_enable");
  cfg = CFG_DEFAULT;
  if (!$value$plusargs("test=%s", test_name)) test_name = "home_random";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
  if (!$value$plusargs("length=%d", length)) length = 30000;
  void'($urandom(seed));
  home = RING_EN ? 2'd1 : 2'd2;
  open_cycle = RING_EN ? cfg_filter_sets(SIZE) / FILTER_BANKS : 1;
  quiet_log = 0;
  trace = $test$plusargs("trace");
  default_knobs();
  set_phase(PHASE_STEADY);
  $display("test %s, seed %0d, ring %0d, %s size, home node %0d", test_name, seed, RING_EN,
           LAYOUT ? "layout" : "full", home);
  apply_reset(10);
  tick(5);

  case (test_name)
    "home_table": test_table();
    "home_counterexamples": test_counterexamples();
    "home_random": test_random(length);
    "home_reserve": test_reserve();
    "home_filter": test_filter();
    "home_wb_merge": test_wb_merge();
    "home_io": test_io();
    "home_errors": test_errors();
    "home_filter_errors": test_filter_errors();
    "home_reset": test_reset();
    "home_standalone": test_standalone();
    default: begin
      $display("FAIL %s: unknown test %s", report_name, test_name);
      $finish;
    end
  endcase
  finish_test();
end
