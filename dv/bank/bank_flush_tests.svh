// Way shutdown tests, included in the testbench module

// flush_busy rises in the cycle after every flush_req and after a falling group_sleep bit
logic                  flush_req_seen;
logic [WAY_GROUPS-1:0] group_sleep_seen;
logic                  group_woke;
int                    snoops_met;

always @(posedge clk) begin
  if (rst) begin
    flush_req_seen   <= 1'b0;
    group_sleep_seen <= '0;
    group_woke       <= 1'b0;
  end else begin
    if (flush_req_seen && !flush_busy) begin
      fail("flush_busy low in the cycle after flush_req");
    end
    if (group_woke && !flush_busy) begin
      fail("flush_busy low in the cycle after a group woke");
    end
    if (flush_req && flush_busy) begin
      fail("flush_req pulsed while flush_busy is high");
    end
    if (idle && flush_busy) begin
      fail("idle while flush_busy is high");
    end
    flush_req_seen   <= flush_req;
    group_sleep_seen <= group_sleep;
    group_woke       <= (group_sleep_seen & ~group_sleep) != '0;
  end
end

function automatic way_mask_t ways_of_groups(logic [WAY_GROUPS-1:0] groups);
  way_mask_t ways;
  for (int g = 0; g < WAY_GROUPS; g++) begin
    ways[g*WAY_GROUP_WAYS+:WAY_GROUP_WAYS] = {WAY_GROUP_WAYS{groups[g]}};
  end
  return ways;
endfunction

task automatic pulse_flush(logic [WAY_GROUPS-1:0] groups);
  @(posedge clk);
  flush_req    <= 1'b1;
  flush_groups <= groups;
  @(posedge clk);
  flush_req    <= 1'b0;
  flush_groups <= '0;
endtask

// Wait for the walk, sending snoops to the pool now and then when asked, and
// to a line that a walker's tracker holds whenever there is one
task automatic wait_flush(int limit, bit snoop);
  longint start;
  start = cycle;
  repeat (2) @(posedge clk);
  while (flush_busy) begin
    if (snoop && (snoops_out < 6)) begin
      for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
        line_addr_t held;
        held = u_bank.trackers[t].addr;
        if (u_bank.trackers[t].busy && (u_bank.trackers[t].home == HOME_NONE) &&
            (u_bank.trackers[t].victim != VICTIM_NONE) && !snoop_line_out.exists(held) &&
            chance(50)) begin
          snoops_met++;
          send_snoop(held, chance(50), int'(cycle % 256));
          break;
        end
      end
    end
    if (snoop && chance(5) && (snoops_out < 6)) begin
      line_addr_t line;
      line = pool[between(0, pool.size() - 1)];
      if (!snoop_line_out.exists(line)) begin
        send_snoop(line, chance(50), int'(cycle % 256));
      end
    end
    @(posedge clk);
    if (cycle - start > longint'(limit)) begin
      fail("flush_busy still high at the limit");
      report_hang();
      return;
    end
  end
  $display("[%0d] walk done after %0d cycles", cycle, cycle - start);
endtask

// No line of the given ways is present in the given sets
task automatic check_ways_empty(int first_set, int sets, way_mask_t ways, int skip_set,
                                int skip_way);
  for (int s = first_set; s < first_set + sets; s++) begin
    peek_set = s;
    @(negedge clk);
    @(negedge clk);
    for (int w = 0; w < WAYS; w++) begin
      dir_t word;
      word = dir_t'(dir_words[w/WAY_GROUP_WAYS][(w%WAY_GROUP_WAYS)*DIR_WORD_BITS+:DIR_BITS]);
      if (ways[w] && tag_words[w][TAG_BITS] && (word.state != STATE_I) &&
          !((s == skip_set) && (w == skip_way))) begin
        fail($sformatf("set %0d way %0d still holds a line after the walk", s, w));
      end
    end
  end
endtask

// Lines of the given ways that need a writeback or a core snoop
task automatic count_busy_lines(int first_set, int sets, way_mask_t ways, output int dirty,
                                output int shared);
  dirty  = 0;
  shared = 0;
  for (int s = first_set; s < first_set + sets; s++) begin
    peek_set = s;
    @(negedge clk);
    @(negedge clk);
    for (int w = 0; w < WAYS; w++) begin
      dir_t word;
      word = dir_t'(dir_words[w/WAY_GROUP_WAYS][(w%WAY_GROUP_WAYS)*DIR_WORD_BITS+:DIR_BITS]);
      if (ways[w] && tag_words[w][TAG_BITS] && (word.state != STATE_I)) begin
        dirty += (word.state == STATE_M) ? 1 : 0;
        shared += (word.cores != '0) ? 1 : 0;
      end
    end
  end
endtask

function automatic int fullest_set(int first_set, int sets);
  int most;
  most = 0;
  for (int s = first_set; s < first_set + sets; s++) begin
    most = (lines_in_set(s) > most) ? lines_in_set(s) : most;
  end
  return most;
endfunction

task automatic test_flush();
  int         dirty;
  int         shared;
  int         txn;
  int         writebacks_before;
  int         engine_before;
  int         earlier;
  bit         held;
  line_addr_t line;
  line_addr_t lost;

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  grant_m_pct      = 30;
  write_pct        = 20;
  writeback_pct    = 20;
  engine_delay_max = 40;
  max_outstanding  = 8;
  make_pool(0, 24, 20);

  // Fill the sets past their ways, with dirty lines in the bank and in cores
  $display("[%0d] warming %0d lines", cycle, pool.size());
  issuing = '1;
  repeat (4000) @(posedge clk);

  // Flush the top group in mid-traffic, with snoops among the requests
  count_busy_lines(0, 24, ways_of_groups(4'b1000), dirty, shared);
  $display("[%0d] flush of group 3: %0d modified lines, %0d lines in cores", cycle, dirty, shared);
  require(dirty > 0, "modified line in the flushed group");
  require(shared > 0, "core copy in the flushed group");
  writebacks_before = writebacks;
  engine_before     = engine_requests;
  cfg.way_group_enable = 4'b0111;
  pulse_flush(4'b1000);
  wait_flush(200000, 1'b1);
  $display("  %0d writebacks, %0d engine requests, %0d snoops met a walker's line",
           writebacks - writebacks_before, engine_requests - engine_before, snoops_met);
  require(snoops_met > 0, "snoop to a line held by the walker");
  repeat (1000) @(posedge clk);
  drain(20000);
  snoop_answers.delete();
  check_ways_empty(0, 24, ways_of_groups(4'b1000), -1, -1);
  check_capacity();

  // Down to one group in mid-traffic, then sleep the other three
  $display("[%0d] down to group 0", cycle);
  issuing = '1;
  repeat (500) @(posedge clk);
  cfg.way_group_enable = 4'b0001;
  pulse_flush(4'b0110);
  wait_flush(200000, 1'b0);
  group_sleep = 4'b1110;
  repeat (3000) @(posedge clk);
  drain(20000);
  check_ways_empty(0, 24, ways_of_groups(4'b1110), -1, -1);
  check_capacity();
  if (fullest_set(0, 24) > WAY_GROUP_WAYS) begin
    fail("a set holds more lines than one group");
  end

  // Wake the groups, wait for their clear and open them again
  $display("[%0d] back up to four groups", cycle);
  issuing = '1;
  @(posedge clk);
  group_sleep <= '0;
  wait_flush(20000, 1'b0);
  check_ways_empty(0, 24, ways_of_groups(4'b1110), -1, -1);
  cfg.way_group_enable = '1;
  repeat (4000) @(posedge clk);
  drain(20000);
  check_capacity();
  require(fullest_set(0, 24) > 3 * WAY_GROUP_WAYS, "set using the woken groups");

  // A tracker holds a victim in the group when its flush starts
  $display("[%0d] flush while a tracker holds a victim in the group", cycle);
  for (int i = 0; i < WAYS; i++) begin
    single_request(i % NUM_CORES, CORE_RD_SHARED, make_line(40, 'h500 + i), 1'b0);
  end
  cfg.way_group_enable = 4'b0100;
  home_delay_min       = 400;
  home_delay_max       = 400;
  line                 = make_line(40, 'h600);
  start_request(0, CORE_RD_SHARED, line, 1'b0, txn);
  held = 1'b0;
  for (int k = 0; (k < 100) && !held; k++) begin
    @(posedge clk);
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (u_bank.trackers[t].busy && (u_bank.trackers[t].addr == line) &&
          (u_bank.trackers[t].way / WAY_GROUP_WAYS == 2)) begin
        held = 1'b1;
      end
    end
  end
  require(held, "miss with its victim in the flushed group");
  cfg.way_group_enable = 4'b1011;
  pulse_flush(4'b0100);
  while (out_valid[0][txn]) begin
    @(posedge clk);
    if (!flush_busy) begin
      fail("flush finished while a tracker held a victim in the group");
      break;
    end
  end
  wait_flush(200000, 1'b0);
  home_delay_min = 4;
  home_delay_max = 30;
  drain(20000);
  check_ways_empty(0, 41, ways_of_groups(4'b0100), -1, -1);
  if (node_state.exists(line)) begin
    fail($sformatf("line %h filled into the flushed group is still held", line));
  end

  // Tag double-bit error: the way is walked and every other line of it written back
  $display("[%0d] tag double-bit error with dirty lines in the way", cycle);
  group_sleep          = 4'b0100;
  cfg.way_group_enable = 4'b0010;
  for (int i = 0; i < 8; i++) begin
    line = make_line(200 + i, 'h800);
    if (i % 2 == 0) begin
      single_request(i % NUM_CORES, CORE_RD_UNIQUE, line, 1'b0);
      golden[line]                  = random_data();
      core_data[i%NUM_CORES][line]  = golden[line];
      core_state[i%NUM_CORES][line] = CORE_M;
    end else begin
      single_request(i % NUM_CORES, CORE_RD_SHARED, line, 1'b0);
      single_request((i + 1) % NUM_CORES, CORE_RD_SHARED, line, 1'b0);
    end
  end
  lost = make_line(208, 'h800);
  single_request(0, CORE_RD_SHARED, lost, 1'b0);
  single_request(0, CORE_EVICT_CLEAN, lost, 1'b0);
  repeat (10) @(posedge clk);
  count_busy_lines(200, 8, way_mask_t'(1) << WAY_GROUP_WAYS, dirty, shared);
  require(shared == 8, "every line of the failing way held by a core");

  cfg.way_group_enable   = 4'b1011;
  expect_err[ERR_TAG_UE] = 1'b1;
  earlier                = seen_count(ERR_TAG_UE);
  flip_tag(208, WAY_GROUP_WAYS, 0);
  flip_tag(208, WAY_GROUP_WAYS, 1);
  node_state.delete(lost);
  writebacks_before = writebacks;
  single_request(1, CORE_RD_SHARED, lost, 1'b0);
  wait_flush(200000, 1'b0);
  drain(20000);
  if (seen_count(ERR_TAG_UE) != earlier + 1) begin
    fail($sformatf("%0d tag error reports for one failed word", seen_count(ERR_TAG_UE) - earlier));
  end
  for (int i = 0; i < 8; i++) begin
    line = make_line(200 + i, 'h800);
    if (node_state.exists(line) || any_core_holds(line)) begin
      fail($sformatf("line %h of the failed way still held after the walk", line));
    end
  end
  require(writebacks - writebacks_before >= 4, "writebacks from the failed way");
  check_ways_empty(200, 9, way_mask_t'(1) << WAY_GROUP_WAYS, 208, WAY_GROUP_WAYS);

  // The failed way stays out of service under more traffic
  pool.delete();
  make_pool(200, 9, 20);
  issuing = '1;
  repeat (3000) @(posedge clk);
  drain(20000);
  check_ways_empty(200, 9, way_mask_t'(1) << WAY_GROUP_WAYS, 208, WAY_GROUP_WAYS);
  check_capacity();
  report_counts();
endtask

// ---------------------------------------------------------------------
// The only open group closes and a disjoint one opens after the flush, as a WAY_ENABLE write
// from 0x4 to 0x1 does. Misses that meet no open group wait until it opens.

int group_waits;
bit count_group_waits;

always @(posedge clk) begin
  if (!rst && count_group_waits && (cfg.way_group_enable == '0) &&
      (u_bank.tracker_busy == '0) && (u_bank.queue_valid != '0)) begin
    group_waits++;
  end
end

function automatic int outstanding();
  int count;
  count = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int t = 0; t < TXNS; t++) begin
      count += out_valid[c][t] ? 1 : 0;
    end
  end
  return count;
endfunction

// Close the open groups, flush them, then wake and open the new ones
task automatic swap_groups(logic [WAY_GROUPS-1:0] old_groups, logic [WAY_GROUPS-1:0] new_groups);
  cfg.way_group_enable = '0;
  pulse_flush(old_groups);
  wait_flush(200000, 1'b0);
  group_sleep = ~new_groups;
  wait_flush(20000, 1'b0);
  cfg.way_group_enable = new_groups;
endtask

task automatic test_group_wait();
  int         txn;
  line_addr_t late[2];

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  grant_m_pct      = 30;
  write_pct        = 20;
  writeback_pct    = 20;
  unique_pct       = 40;
  engine_delay_max = 40;
  max_outstanding  = 8;
  make_pool(0, 16, 4);

  // Put the other groups to sleep, then run misses, stores and writebacks in group 2 alone
  $display("[%0d] warming %0d lines in group 2", cycle, pool.size());
  cfg.way_group_enable = 4'b0100;
  pulse_flush(4'b1011);
  wait_flush(20000, 1'b0);
  group_sleep = 4'b1011;
  issuing     = '1;
  repeat (3000) @(posedge clk);
  drain(20000);

  // Close group 2 and flush it, leaving no group open
  $display("[%0d] closing group 2 with no group open", cycle);
  cfg.way_group_enable = '0;
  pulse_flush(4'b0100);
  wait_flush(200000, 1'b0);
  for (int i = 0; (i < 20000) && (u_bank.tracker_busy != '0); i++) begin
    @(posedge clk);
  end
  require(u_bank.tracker_busy == '0, "trackers idle after the flush");

  // Send a read and a unique miss while no tracker is busy
  late[0] = make_line(3, 'h700);
  late[1] = make_line(9, 'h701);
  count_group_waits = 1'b1;
  start_request(0, CORE_RD_SHARED, late[0], 1'b0, txn);
  start_request(1, CORE_RD_UNIQUE, late[1], 1'b0, txn);
  repeat (300) @(posedge clk);
  $display("[%0d] %0d misses wait, %0d cycles with a waiter and no tracker busy", cycle,
           outstanding(), group_waits);
  require(outstanding() == 2, "misses waiting for a group");
  require(group_waits > 0, "waiter with no group open and no tracker busy");

  // Wake group 0, clear it and open it
  $display("[%0d] waking group 0", cycle);
  group_sleep = 4'b1110;
  wait_flush(20000, 1'b0);
  require(outstanding() == 2, "misses still waiting while group 0 is closed");
  cfg.way_group_enable = 4'b0001;
  for (int i = 0; (i < 2000) && (outstanding() != 0); i++) begin
    @(posedge clk);
  end
  if (outstanding() != 0) begin
    fail("misses still waiting 2000 cycles after group 0 opened");
    report_hang();
  end
  count_group_waits = 1'b0;
  drain(20000);
  foreach (late[i]) begin
    if (!node_state.exists(late[i])) begin
      fail($sformatf("miss %h not held after group 0 opened", late[i]));
    end
  end
  check_ways_empty(0, 16, ways_of_groups(4'b1110), -1, -1);

  // Move from group 0 back to group 2 under traffic
  $display("[%0d] traffic in group 0", cycle);
  group_waits       = 0;
  count_group_waits = 1'b1;
  issuing           = '1;
  repeat (3000) @(posedge clk);
  $display("[%0d] from group 0 to group 2 under traffic", cycle);
  swap_groups(4'b0001, 4'b0100);
  count_group_waits = 1'b0;
  $display("[%0d] group 2 open, %0d cycles with a waiter and no tracker busy", cycle,
           group_waits);
  repeat (3000) @(posedge clk);
  drain(20000);
  check_ways_empty(0, 16, ways_of_groups(4'b1011), -1, -1);
  check_capacity();
  report_counts();
endtask
