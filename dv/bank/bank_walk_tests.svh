// Flush walker sweep and error note tests

// Sweep order probe. Every sweep issues its passes in set order from set 0 to the last set, each
// set once, so a pass to any other set is a repeated or skipped set.
bit     check_sweeps;
int     sweep_next_set;
int     sweep_passes;
int     sweeps_done;
int     walker_wait;
int     walker_long_waits;
int     multi_way_fails;

always @(posedge clk) begin
  if (rst) begin
    sweep_next_set = 0;
    walker_wait    = 0;
  end else begin
    if (check_sweeps && u_bank.flush_issue) begin
      int set;
      set = set_of_line(u_bank.flush_addr);
      if (set != sweep_next_set) begin
        fail($sformatf("walker pass to set %0d where the sweep is at set %0d", set,
                       sweep_next_set));
      end
      sweep_passes++;
      if (set == cfg_sets(SIZE) - 1) begin
        sweeps_done++;
        sweep_next_set = 0;
      end else begin
        sweep_next_set = set + 1;
      end
    end

    // Count walker requests held two cycles or more, the case a set counter slip needs
    if (u_bank.flush_request && !u_bank.flush_issue) begin
      walker_wait++;
      if (walker_wait == 2) begin
        walker_long_waits++;
      end
    end else begin
      walker_wait = 0;
    end

    if (u_bank.fail_valid && ($countones(u_bank.fail_ways) > 1)) begin
      multi_way_fails++;
    end
  end
end

// Start one request per line over all cores, then wait until every one has finished
task automatic request_lines(line_addr_t lines[$], core_op_e ops[$]);
  int txn;
  foreach (lines[i]) begin
    start_request(i % NUM_CORES, ops[i], lines[i], 1'b0, txn);
  end
  drain(50000);
endtask

// Line in each way of a set, or an empty address where the way holds none of the lines
task automatic map_ways(line_addr_t lines[$], output line_addr_t by_way[WAYS]);
  int way;
  foreach (by_way[w]) begin
    by_way[w] = '0;
  end
  foreach (lines[i]) begin
    find_way(lines[i], way);
    if (way >= 0) begin
      by_way[way] = lines[i];
    end
  end
endtask

// ---------------------------------------------------------------------
// A flush of one group under traffic, with a line of the group in every set

task automatic test_flush_sweep();
  int         sets;
  int         dirty;
  int         shared;
  int         left;
  line_addr_t warm     [$];
  core_op_e   warm_ops [$];

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  sets = cfg_sets(SIZE);
  max_outstanding = 8;

  // Fill group 3 alone, one line in every set, in four kinds of state
  $display("[%0d] warming one line of group 3 in each of %0d sets", cycle, sets);
  cfg.way_group_enable = 4'b1000;
  for (int s = 0; s < sets; s++) begin
    warm.push_back(make_line(s, 'h900));
    warm_ops.push_back(((s % 4) == 1 || (s % 4) == 3) ? CORE_RD_UNIQUE : CORE_RD_SHARED);
  end
  request_lines(warm, warm_ops);

  // Store into the unique lines, then write back or evict half of all lines
  foreach (warm[i]) begin
    int c;
    int txn;
    c = i % NUM_CORES;
    if (warm_ops[i] == CORE_RD_UNIQUE) begin
      golden[warm[i]]        = random_data();
      core_data[c][warm[i]]  = golden[warm[i]];
      core_state[c][warm[i]] = CORE_M;
    end
    if ((i % 4) == 0) begin
      start_request(c, CORE_EVICT_CLEAN, warm[i], 1'b0, txn);
    end else if ((i % 4) == 1) begin
      start_request(c, CORE_WB_DIRTY, warm[i], 1'b0, txn);
    end
  end
  drain(50000);

  count_busy_lines(0, sets, ways_of_groups(4'b1000), dirty, shared);
  $display("[%0d] group 3 holds %0d modified lines and %0d lines in cores", cycle, dirty, shared);
  require(dirty > 0, "modified line in the flushed group");
  require(shared > 0, "core copy in the flushed group");
  left = 0;
  foreach (warm[i]) begin
    left += node_state.exists(warm[i]) ? 1 : 0;
  end
  if (left != sets) begin
    fail($sformatf("%0d of %0d warmed lines held before the flush", left, sets));
  end

  // Traffic on other lines in the other groups, then the flush under that traffic
  $display("[%0d] traffic in groups 0 to 2", cycle);
  cfg.way_group_enable = 4'b0111;
  issue_pct            = 60;
  evict_pct            = 30;
  write_pct            = 10;
  writeback_pct        = 30;
  make_pool(0, sets, 1);
  issuing = '1;
  repeat (3000) @(posedge clk);

  $display("[%0d] flush of group 3", cycle);
  check_sweeps = 1'b1;
  pulse_flush(4'b1000);
  wait_flush(400000, 1'b1);
  $display("  %0d passes in %0d sweeps, %0d walker waits of two cycles or more", sweep_passes,
           sweeps_done, walker_long_waits);
  require(walker_long_waits > 0, "walker request held two cycles");
  repeat (500) @(posedge clk);
  drain(20000);
  check_sweeps = 1'b0;

  // Every line of the group has left the node, and reads back with its last data
  $display("[%0d] checking %0d sets and reading every warmed line back", cycle, sets);
  check_ways_empty(0, sets, ways_of_groups(4'b1000), -1, -1);
  foreach (warm[i]) begin
    if (node_state.exists(warm[i])) begin
      fail($sformatf("line %h of the flushed group still held after the walk", warm[i]));
    end
    warm_ops[i] = CORE_RD_SHARED;
  end
  request_lines(warm, warm_ops);
  check_capacity();
  report_counts();
endtask

// ---------------------------------------------------------------------
// Tag double-bit errors in two ways of one set

localparam int LOW_WAY = 4;
localparam int HIGH_WAY = 9;

line_addr_t tag_ue_addrs[$];

always @(posedge clk) begin
  if (!rst && err.valid && (err.kind == ERR_TAG_UE)) begin
    tag_ue_addrs.push_back(err.addr);
  end
end

// Address that a tag word reports after the probe has flipped its two lowest bits
function automatic line_addr_t flipped_line(line_addr_t line);
  return line ^ (line_addr_t'(3) << (LINE_ADDR_BITS - TAG_BITS));
endfunction

function automatic bit reported(line_addr_t addr);
  foreach (tag_ue_addrs[i]) begin
    if (tag_ue_addrs[i] == addr) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Fill every way of a set with clean lines that no core holds
task automatic fill_set(int set, int first_tag, output line_addr_t by_way[WAYS]);
  line_addr_t lines    [$];
  core_op_e   fill_ops [$];
  core_op_e   evict_ops[$];
  for (int i = 0; i < WAYS; i++) begin
    lines.push_back(make_line(set, first_tag + i));
    fill_ops.push_back(CORE_RD_SHARED);
    evict_ops.push_back(CORE_EVICT_CLEAN);
  end
  request_lines(lines, fill_ops);
  request_lines(lines, evict_ops);
  map_ways(lines, by_way);
  for (int w = 0; w < WAYS; w++) begin
    if (by_way[w] == '0) begin
      fail($sformatf("way %0d of set %0d holds none of the filled lines", w, set));
    end
  end
endtask

task automatic fail_tag(int set, int way, line_addr_t line);
  flip_tag(set, way, 0);
  flip_tag(set, way, 1);
  node_state.delete(line);
endtask

// A lookup fails two ways at once, and the walk of both then meets another error of the high
// way at the set that way last reported before a reset
task automatic test_flush_noted();
  int         noted_set;
  int         lookup_set;
  int         earlier;
  line_addr_t noted_lines [WAYS];
  line_addr_t lookup_lines[WAYS];

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_UE] = 1'b1;
  // The walk reaches the high way's other failed word before the set of the lookup
  noted_set  = cfg_sets(SIZE) - 40;
  lookup_set = cfg_sets(SIZE) - 12;

  // Fail the high way alone, so that its error at this set is the one reported
  $display("[%0d] tag double-bit error in way %0d of set %0d", cycle, HIGH_WAY, noted_set);
  fill_set(noted_set, 'hA00, noted_lines);
  earlier = seen_count(ERR_TAG_UE);
  fail_tag(noted_set, HIGH_WAY, noted_lines[HIGH_WAY]);
  single_request(0, CORE_RD_SHARED, make_line(noted_set, 'hB00), 1'b0);
  wait_flush(200000, 1'b0);
  drain(20000);
  if (seen_count(ERR_TAG_UE) != earlier + 1) begin
    fail($sformatf("%0d tag error reports for one failed word", seen_count(ERR_TAG_UE) - earlier));
  end

  $display("[%0d] bank reset", cycle);
  reset_bank();
  tag_ue_addrs.delete();

  // Fail the high way again at that set, and both ways at another set
  fill_set(noted_set, 'hA00, noted_lines);
  fill_set(lookup_set, 'hC00, lookup_lines);
  $display("[%0d] tag double-bit errors in way %0d of set %0d and ways %0d and %0d of set %0d",
           cycle, HIGH_WAY, noted_set, LOW_WAY, HIGH_WAY, lookup_set);
  earlier = seen_count(ERR_TAG_UE);
  multi_way_fails = 0;
  fail_tag(noted_set, HIGH_WAY, noted_lines[HIGH_WAY]);
  fail_tag(lookup_set, LOW_WAY, lookup_lines[LOW_WAY]);
  fail_tag(lookup_set, HIGH_WAY, lookup_lines[HIGH_WAY]);
  single_request(1, CORE_RD_SHARED, make_line(lookup_set, 'hB01), 1'b0);
  wait_flush(200000, 1'b0);
  drain(20000);
  require(multi_way_fails > 0, "lookup failing two ways");

  // Each failed word is counted once, and the one the lookup did not meet is reported by address
  if (seen_count(ERR_TAG_UE) != earlier + 3) begin
    fail($sformatf("%0d tag error reports for three failed words",
                   seen_count(ERR_TAG_UE) - earlier));
  end
  if (!reported(flipped_line(lookup_lines[LOW_WAY]))) begin
    fail($sformatf("no tag error report for %h", flipped_line(lookup_lines[LOW_WAY])));
  end
  if (!reported(flipped_line(noted_lines[HIGH_WAY]))) begin
    fail($sformatf("no tag error report for %h, found by the walk after the reset",
                   flipped_line(noted_lines[HIGH_WAY])));
  end
  check_capacity();
  report_counts();
endtask

// A lookup fails two ways at once, and each failed word is reported once
task automatic test_flush_ue_count();
  int         set;
  int         earlier;
  line_addr_t lines[WAYS];

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_UE] = 1'b1;
  set = cfg_sets(SIZE) - 40;

  $display("[%0d] tag double-bit errors in ways %0d and %0d of set %0d", cycle, LOW_WAY,
           HIGH_WAY, set);
  fill_set(set, 'hC00, lines);
  earlier = seen_count(ERR_TAG_UE);
  multi_way_fails = 0;
  fail_tag(set, LOW_WAY, lines[LOW_WAY]);
  fail_tag(set, HIGH_WAY, lines[HIGH_WAY]);
  single_request(1, CORE_RD_SHARED, make_line(set, 'hB01), 1'b0);
  wait_flush(200000, 1'b0);
  drain(20000);
  require(multi_way_fails > 0, "lookup failing two ways");
  if (seen_count(ERR_TAG_UE) != earlier + 2) begin
    fail($sformatf("%0d tag error reports for two failed words", seen_count(ERR_TAG_UE) - earlier));
  end
  check_capacity();
  report_counts();
endtask

// One way fails at two sets, and the walk reports the word that the lookup did not meet before it
// reaches the set of the lookup
task automatic test_flush_ue_two_sets();
  int         walk_set;
  int         lookup_set;
  int         earlier;
  line_addr_t walk_lines  [WAYS];
  line_addr_t lookup_lines[WAYS];

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_UE] = 1'b1;
  walk_set   = cfg_sets(SIZE) - 40;
  lookup_set = cfg_sets(SIZE) - 12;

  $display("[%0d] tag double-bit errors in way %0d of sets %0d and %0d", cycle, HIGH_WAY, walk_set,
           lookup_set);
  fill_set(walk_set, 'hA00, walk_lines);
  fill_set(lookup_set, 'hC00, lookup_lines);
  earlier = seen_count(ERR_TAG_UE);
  fail_tag(walk_set, HIGH_WAY, walk_lines[HIGH_WAY]);
  fail_tag(lookup_set, HIGH_WAY, lookup_lines[HIGH_WAY]);
  single_request(1, CORE_RD_SHARED, make_line(lookup_set, 'hB01), 1'b0);
  wait_flush(200000, 1'b0);
  drain(20000);

  // Each failed word is reported once
  if (seen_count(ERR_TAG_UE) != earlier + 2) begin
    fail($sformatf("%0d tag error reports for two failed words", seen_count(ERR_TAG_UE) - earlier));
  end
  if (!reported(flipped_line(walk_lines[HIGH_WAY]))) begin
    fail($sformatf("no tag error report for %h, found by the walk",
                   flipped_line(walk_lines[HIGH_WAY])));
  end
  check_capacity();
  report_counts();
endtask
