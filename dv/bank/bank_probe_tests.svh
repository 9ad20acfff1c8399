// Tag double-bit error probes, included in the testbench module

localparam int PROBE_SET = 20;
localparam logic [WAY_GROUPS-1:0] PROBE_GROUPS = 4'b0100;
localparam int PROBE_FIRST_WAY = 8;
localparam int PROBE_LIMIT = 5000;
localparam int PROBE_QUICK = 300;

// Completion of each core transaction, and where each line's operations went
bit              probe_checks;
bit              probe_done   [  NUM_CORES] [TXNS];
core_fill_kind_e probe_kind   [  NUM_CORES] [TXNS];
longint          probe_read_at[line_addr_t];
int              probe_way    [line_addr_t];
int              probe_errors;

always @(posedge clk) begin
  if (!rst && probe_checks) begin
    if (rsp.valid && rsp.ready) begin
      int         c;
      int         t;
      line_addr_t line;
      c = int'(rsp.core);
      t = int'(rsp.txn);
      line = out_line[c][t];
      probe_done[c][t] = 1'b1;
      probe_kind[c][t] = rsp.kind;

      // An error completion carries the flag and never stands for a line that the node holds
      if (rsp.kind == CORE_FILL_ERROR) begin
        probe_errors++;
        if (!rsp.error) begin
          fail($sformatf("error completion to core %0d for %h without the error flag", c, line));
        end
        if (node_state.exists(
                line
            ) && ((out_op[c][t] == CORE_RD_SHARED) ||
                  ((out_op[c][t] == CORE_RD_UNIQUE) && (node_state[line] != STATE_S)))) begin
          fail($sformatf(
               "%s of core %0d for %h completed with an error while the node holds it in %s",
               out_op[c][t].name(),
               c,
               line,
               node_state[line].name()
               ));
        end
      end
    end

    // Note the first read stage of each lookup and snoop, and the way of each tracker
    if (u_bank.u_pipe.op_r.valid && ((u_bank.u_pipe.op_r.kind == PASS_LOOKUP) ||
                                     (u_bank.u_pipe.op_r.kind == PASS_SNOOP)) &&
        !probe_read_at.exists(
            u_bank.u_pipe.op_r.addr
        )) begin
      probe_read_at[u_bank.u_pipe.op_r.addr] = cycle;
    end
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (u_bank.trackers[t].busy && !probe_way.exists(u_bank.trackers[t].addr)) begin
        probe_way[u_bank.trackers[t].addr] = int'(u_bank.trackers[t].way);
      end
    end
  end
end

task automatic probe_begin();
  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_UE] = 1'b1;
  probe_checks = 1'b1;
  rsp_ready_pct = 100;
  home_from_memory = 1'b1;
  grant_m_pct = 0;
  probe_read_at.delete();
  probe_way.delete();
endtask

// Start a fresh bank with one group open
task automatic probe_reset(logic [WAY_GROUPS-1:0] groups);
  set_defaults();
  probe_begin();
  cfg.way_group_enable = groups;
  reset_bank();
endtask

task automatic probe_issue(int c, core_op_e op, line_addr_t line, output int txn);
  start_request(c, op, line, 1'b0, txn);
  probe_done[c][txn] = 1'b0;
endtask

task automatic probe_wait(int c, int txn, int limit, string what);
  longint start;
  start = cycle;
  while (!probe_done[c][txn] || (present[c] != PRESENT_IDLE)) begin
    @(posedge clk);
    if (cycle - start > longint'(limit)) begin
      fail($sformatf("%s of core %0d not completed within %0d cycles", what, c, limit));
      report_hang();
      return;
    end
  end
endtask

task automatic probe_expect(int c, int txn, core_fill_kind_e kind, string what);
  if (!probe_done[c][txn]) begin
    fail($sformatf("%s of core %0d has no completion", what, c));
  end else if (probe_kind[c][txn] != kind) begin
    fail($sformatf(
         "%s of core %0d for %h completed with %s, expected %s",
         what,
         c,
         out_line[c][txn],
         probe_kind[c][txn].name(),
         kind.name()
         ));
  end
endtask

// Send one request, wait for it and check its completion
task automatic probe_request(int c, core_op_e op, line_addr_t line, core_fill_kind_e kind,
                             string what);
  int txn;
  if (kind == CORE_FILL_ERROR) begin
    probe_allow_error(line);
  end
  probe_issue(c, op, line, txn);
  probe_wait(c, txn, PROBE_LIMIT, what);
  probe_expect(c, txn, kind, what);
endtask

function automatic void probe_allow_error(line_addr_t line);
  failed_lines[line] = failed_lines.exists(line) ? failed_lines[line] + 1 : 1;
endfunction

task automatic probe_acked(int c);
  longint start;
  start = cycle;
  while (ack_queue[c].size() != 0) begin
    @(posedge clk);
    if (cycle - start > longint'(PROBE_QUICK)) begin
      fail($sformatf("core %0d fill acknowledgments still queued", c));
      return;
    end
  end
endtask

// Store into a line that the core holds exclusively
task automatic probe_store(int c, line_addr_t line);
  probe_acked(c);
  if ((state_of(c, line) == CORE_E) || (state_of(c, line) == CORE_M)) begin
    golden[line]         = random_data();
    golden_poison[line]  = '0;
    core_data[c][line]   = golden[line];
    core_poison[c][line] = '0;
    core_state[c][line]  = CORE_M;
  end
endtask

// Place clean lines that no core holds in the open ways of one set
task automatic probe_warm(int set, int first_tag, int count, output line_addr_t by_way[WAYS]);
  line_addr_t lines    [$];
  core_op_e   fill_ops [$];
  core_op_e   evict_ops[$];
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_line(set, first_tag + i));
    fill_ops.push_back(CORE_RD_SHARED);
    evict_ops.push_back(CORE_EVICT_CLEAN);
  end
  request_lines(lines, fill_ops);
  request_lines(lines, evict_ops);
  repeat (20) @(posedge clk);
  map_ways(lines, by_way);
endtask

// Plant a double-bit error in each given way of a set
task automatic probe_fail_ways(int set, way_mask_t ways, line_addr_t by_way[WAYS]);
  for (int w = 0; w < WAYS; w++) begin
    if (ways[w]) begin
      if (by_way[w] == '0) begin
        fail($sformatf("way %0d of set %0d holds no warmed line", w, set));
      end
      fail_tag(set, w, by_way[w]);
    end
  end
endtask

task automatic probe_read_set(int set, output logic [63:0] tags[WAYS],
                              output logic [63:0] dirs[WAY_GROUPS]);
  peek_set = set;
  @(negedge clk);
  @(negedge clk);
  tags = tag_words;
  dirs = dir_words;
endtask

// The walk has finished, every request is answered and the bank goes idle
task automatic probe_settle();
  longint start;
  wait_flush(200000, 1'b0);
  drain(20000);
  start = cycle;
  while (!idle) begin
    @(posedge clk);
    if (cycle - start > longint'(PROBE_QUICK)) begin
      fail("bank not idle after the walk and the drain");
      report_hang();
      return;
    end
  end
  if ((u_bank.queue_valid != '0) || (u_bank.tracker_busy != '0)) begin
    fail($sformatf(
         "conflict queue %b and trackers %b left busy", u_bank.queue_valid, u_bank.tracker_busy));
  end
endtask

task automatic probe_reports(int earlier, int planted);
  if (seen_count(ERR_TAG_UE) != earlier + planted) begin
    fail($sformatf(
         "%0d tag error reports for %0d failed words", seen_count(ERR_TAG_UE) - earlier, planted));
  end
endtask

// A line of a walked way has left the node and every core
task automatic probe_gone(line_addr_t line, string what);
  if (node_state.exists(line)) begin
    fail($sformatf("%s %h still held by the node after the walk", what, line));
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    if (state_of(c, line) != CORE_I) begin
      fail($sformatf("core %0d still holds %s %h after the walk", c, what, line));
    end
  end
endtask

// Every line that no cache holds reads back from memory with its last data
task automatic probe_memory();
  foreach (golden[line]) begin
    if (!node_state.exists(
            line
        ) && !any_core_holds(
            line
        ) && !lost_lines.exists(
            line
        ) && (golden[line] != memory[line])) begin
      fail($sformatf("last data of %h lost, memory holds older data", line));
    end
  end
endtask

function automatic way_mask_t probe_group_ways();
  return ways_of_groups(PROBE_GROUPS);
endfunction

// ---------------------------------------------------------------------
// Two misses to two sets, the second right behind the lookup that fails the last good ways

int probe_behind_rounds;

task automatic test_probe_behind();
  int gaps[5];
  int second_sets[3];
  int round;

  gaps = '{0, 1, 2, 3, 4};
  second_sets = '{3, PROBE_SET + 1, cfg_sets(SIZE) - 1};
  probe_behind_rounds = 0;
  round = 0;
  foreach (gaps[g]) begin
    foreach (second_sets[s]) begin
      probe_behind_round(gaps[g], second_sets[s], round);
      round++;
    end
  end
  require(probe_behind_rounds > 0, "second miss one stage behind the failing lookup");
endtask

// Odd rounds fail the two lower ways of the group elsewhere first, so that the planted set holds
// the last two good ways. The placed second line is then stored into and checked by a snoop, a
// writeback and a read, or a read alone, before the walk removes it.
task automatic probe_behind_round(int gap, int second_set, int round);
  line_addr_t        warm         [      WAYS];
  line_addr_t        early        [      WAYS];
  line_addr_t        first;
  line_addr_t        second;
  int                first_txn;
  int                second_txn;
  int                earlier;
  int                homes_before;
  int                planted;
  longint            distance;
  bit                after;
  way_mask_t         failing;
  logic       [63:0] tags_before  [      WAYS];
  logic       [63:0] dirs_before  [WAY_GROUPS];
  logic       [63:0] tags_after   [      WAYS];
  logic       [63:0] dirs_after   [WAY_GROUPS];

  probe_reset(PROBE_GROUPS);
  $display("[%0d] round %0d: second miss to set %0d, %0d cycles behind", cycle, round, second_set,
           gap);
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  earlier = seen_count(ERR_TAG_UE);
  planted = 0;
  failing = probe_group_ways();
  if (round % 2 == 1) begin
    probe_warm(PROBE_SET - 1, 'h400, WAY_GROUP_WAYS, early);
    probe_fail_ways(PROBE_SET - 1, way_mask_t'(3) << PROBE_FIRST_WAY, early);
    planted += 2;
    probe_request(3, CORE_RD_SHARED, make_line(PROBE_SET - 1, 'h480), CORE_FILL_DATA,
                  "miss with two good ways left");
    wait_flush(200000, 1'b0);
    failing = way_mask_t'(3) << (PROBE_FIRST_WAY + 2);
  end

  // Fail the last good ways in the first set, and send the second miss right behind
  probe_read_set(second_set, tags_before, dirs_before);
  homes_before = home_requests;
  first = make_line(PROBE_SET, 'h500 + round);
  second = make_line(second_set, 'h600 + round);
  probe_fail_ways(PROBE_SET, failing, warm);
  planted += $countones(failing);
  probe_allow_error(first);
  probe_allow_error(second);
  probe_read_at.delete();
  probe_issue(0, CORE_RD_SHARED, first, first_txn);
  repeat (gap) @(posedge clk);
  probe_issue(1, CORE_RD_UNIQUE, second, second_txn);
  probe_wait(0, first_txn, PROBE_LIMIT, "miss that found the failed ways");
  probe_wait(1, second_txn, PROBE_LIMIT, "miss behind it");
  probe_expect(0, first_txn, CORE_FILL_ERROR, "miss that found the failed ways");

  distance = 0;
  if (probe_read_at.exists(first) && probe_read_at.exists(second)) begin
    distance = probe_read_at[second] - probe_read_at[first];
  end else begin
    fail("lookups of the two misses not seen in the read stage");
  end
  after = distance > 0;
  probe_behind_rounds += (distance == 1) ? 1 : 0;
  $display("  second lookup %0d cycles behind the first, completed with %s%s", distance,
           probe_kind[1][second_txn].name(), probe_way.exists(second) ? $sformatf
           (" in way %0d", probe_way[second]) : "");

  // Every open way failed before the second lookup chose a way
  if (after && (probe_kind[1][second_txn] != CORE_FILL_ERROR)) begin
    fail($sformatf(
         "miss %h %0d cycles behind the failing lookup was placed in way %0d, which had failed",
         second,
         distance,
         probe_way.exists(
             second
         ) ? probe_way[second] : -1
         ));
  end
  if (probe_kind[1][second_txn] == CORE_FILL_ERROR) begin
    probe_read_set(second_set, tags_after, dirs_after);
    for (int w = 0; w < WAYS; w++) begin
      if (tags_after[w] != tags_before[w]) begin
        fail($sformatf("error miss changed the tag of way %0d in set %0d", w, second_set));
      end
    end
    for (int g = 0; g < WAY_GROUPS; g++) begin
      if (dirs_after[g] != dirs_before[g]) begin
        fail($sformatf("error miss changed the directory of group %0d in set %0d", g, second_set));
      end
    end
    if (home_requests != homes_before) begin
      fail($sformatf("%0d home requests for two error misses", home_requests - homes_before));
    end
    if (probe_way.exists(first) || probe_way.exists(second)) begin
      fail("error miss took a tracker");
    end
  end else begin
    probe_placed(second, 1, round % 3);
  end
  failed_lines.delete();

  // The walk removes a line placed in a failed way, with its cores' copies
  probe_settle();
  if (probe_way.exists(second) && failing[probe_way[second]]) begin
    probe_gone(second, "line placed in a failed way");
  end
  check_ways_empty(second_set, 1, failing, -1, -1);
  probe_reports(earlier, planted);
  check_capacity();
  probe_memory();
endtask

// A line that a core holds must stay visible to snoops, writebacks and reads of other cores. The
// walk may take the line at any time, so a read may also fail, but only once the node has let the
// line go, which the error completion check sees.
task automatic probe_placed(line_addr_t line, int owner, int variant);
  snoop_answer_t answer;
  bit            dirty;
  probe_store(owner, line);
  dirty = state_of(owner, line) == CORE_M;
  $display("[%0d] core %0d holds %h in %s, probe %0d", cycle, owner, line, state_of(owner, line
           ).name(), variant);
  case (variant)
    0: begin
      send_snoop(line, 1'b0, 9);
      wait_snoop_answer(line, PROBE_LIMIT, answer);
      if (dirty && !answer.hdr.has_data && !pushed_lines.exists(line)) begin
        fail($sformatf("SnpShared of %h, held in M by core %0d, answered without data", line, owner
             ));
      end
      if (state_of(owner, line) == CORE_M) begin
        fail($sformatf("core %0d kept %h in M after a SnpShared", owner, line));
      end
    end
    1: begin
      if (dirty) begin
        probe_request(owner, CORE_WB_DIRTY, line, CORE_FILL_WB_COMP,
                      "writeback of the placed line");
      end
      probe_read(2, line, "read of the placed line");
    end
    default: begin
      probe_read(2, line, "read of the placed line");
    end
  endcase
endtask

task automatic probe_read(int c, line_addr_t line, string what);
  int txn;
  probe_allow_error(line);
  probe_issue(c, CORE_RD_SHARED, line, txn);
  probe_wait(c, txn, PROBE_LIMIT, what);
  $display("  %s %h completed with %s", what, line, probe_kind[c][txn].name());
endtask

// ---------------------------------------------------------------------
// A snoop finds the double-bit error in the last good way, and misses follow it

int probe_snoop_rounds;

task automatic test_probe_snoop();
  probe_snoop_rounds = 0;
  for (int round = 0; round < 4; round++) begin
    probe_snoop_round(round);
  end
  require(probe_snoop_rounds > 0, "miss one stage behind the failing snoop");
endtask

task automatic probe_snoop_round(int round);
  line_addr_t    warm         [WAYS];
  line_addr_t    early        [WAYS];
  line_addr_t    kept;
  line_addr_t    snooped;
  line_addr_t    miss;
  int            txn;
  int            earlier;
  int            homes_before;
  longint        distance;
  snoop_answer_t answer;

  probe_reset(PROBE_GROUPS);
  $display("[%0d] round %0d: snoop fails the last good way, miss %0d cycles later", cycle, round,
           round);
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  probe_warm(PROBE_SET - 1, 'h400, WAY_GROUP_WAYS, early);
  earlier = seen_count(ERR_TAG_UE);

  // Fail three ways through a lookup in the set before, which then fills the fourth there
  probe_fail_ways(PROBE_SET - 1, way_mask_t'(7) << PROBE_FIRST_WAY, early);
  kept = make_line(PROBE_SET - 1, 'h480);
  probe_request(3, CORE_RD_UNIQUE, kept, CORE_FILL_DATA, "miss with one good way left");
  probe_store(3, kept);
  wait_flush(200000, 1'b0);

  // The snoop finds the last good way's error, either for its own line or another line of the set
  probe_fail_ways(PROBE_SET, way_mask_t'(1) << (PROBE_FIRST_WAY + 3), warm);
  snooped = (round % 2 == 0) ? warm[PROBE_FIRST_WAY+3] : make_line(PROBE_SET, 'h700);
  miss = make_line(PROBE_SET + 5 + round, 'h800);
  homes_before = home_requests;
  probe_read_at.delete();
  send_snoop(snooped, round >= 2, 5);
  probe_allow_error(miss);
  repeat (round) @(posedge clk);
  probe_issue(0, (round % 2 == 0) ? CORE_RD_SHARED : CORE_RD_UNIQUE, miss, txn);
  wait_snoop_answer(snooped, PROBE_LIMIT, answer);
  if ((answer.hdr.state != STATE_I) || answer.hdr.has_data) begin
    fail($sformatf(
         "snoop of lost line %h answered %s, data %0d",
         snooped,
         answer.hdr.state.name(),
         answer.hdr.has_data
         ));
  end
  probe_wait(0, txn, PROBE_LIMIT, "miss behind the snoop");
  probe_expect(0, txn, CORE_FILL_ERROR, "miss behind the snoop");
  if (probe_read_at.exists(snooped) && probe_read_at.exists(miss)) begin
    distance = probe_read_at[miss] - probe_read_at[snooped];
    probe_snoop_rounds += (distance == 1) ? 1 : 0;
    $display("  miss lookup %0d cycles behind the snoop", distance);
  end else begin
    fail("snoop or miss not seen in the read stage");
  end

  // Later misses in the failed set and elsewhere fail too, and a hint is dropped quietly
  probe_request(1, CORE_RD_SHARED, make_line(PROBE_SET, 'h701), CORE_FILL_ERROR,
                "read miss in the failed set");
  probe_request(2, CORE_RD_UNIQUE, make_line(PROBE_SET + 40, 'h702), CORE_FILL_ERROR,
                "unique miss in another set");
  start_request(4, CORE_EVICT_CLEAN, make_line(PROBE_SET + 41, 'h703), 1'b0, txn);
  repeat (20) @(posedge clk);
  if (home_requests != homes_before) begin
    fail($sformatf("%0d home requests after every open way failed", home_requests - homes_before));
  end
  failed_lines.delete();

  // The last good way's walk takes the line that core 3 stored into
  probe_settle();
  probe_gone(kept, "line of the last good way");
  probe_reports(earlier, 4);
  check_capacity();
  probe_memory();
endtask

// ---------------------------------------------------------------------
// The last good ways fail while every tracker is busy and a miss waits for one

task automatic test_probe_trackers();
  line_addr_t warm         [             WAYS];
  line_addr_t held         [TRACKERS_PER_BANK];
  int         held_txn     [TRACKERS_PER_BANK];
  int         read_txn     [TRACKERS_PER_BANK];
  line_addr_t waiter;
  line_addr_t finder;
  line_addr_t late;
  int         waiter_txn;
  int         finder_txn;
  int         late_txn;
  int         earlier;
  int         homes_before;
  longint     start;

  probe_reset(PROBE_GROUPS);
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);

  // Hold every tracker with a long home delay
  $display("[%0d] eight misses hold every tracker", cycle);
  home_delay_min = 800;
  home_delay_max = 800;
  homes_before   = home_requests;
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    held[t] = make_line(40 + t, 'h900);
    probe_issue(t % NUM_CORES, (t % 2 == 0) ? CORE_RD_UNIQUE : CORE_RD_SHARED, held[t],
                held_txn[t]);
  end
  start = cycle;
  while ((u_bank.tracker_busy != '1) || (home_requests != homes_before + TRACKERS_PER_BANK)) begin
    @(posedge clk);
    if (cycle - start > longint'(PROBE_QUICK)) begin
      fail("eight misses did not take every tracker");
      break;
    end
  end
  home_delay_min = 4;
  home_delay_max = 30;

  // A ninth miss waits for a tracker while the ways are good
  waiter = make_line(48, 'h900);
  probe_allow_error(waiter);
  probe_issue(0, CORE_RD_SHARED, waiter, waiter_txn);
  repeat (50) @(posedge clk);
  if (probe_done[0][waiter_txn]) begin
    fail("miss completed while every tracker was busy and the open ways were good");
  end

  // The last good ways fail under a lookup, which must not wait for a tracker
  $display("[%0d] every open way fails while the trackers are busy", cycle);
  earlier = seen_count(ERR_TAG_UE);
  probe_fail_ways(PROBE_SET, probe_group_ways(), warm);
  finder = make_line(PROBE_SET, 'h500);
  probe_allow_error(finder);
  probe_issue(1, CORE_RD_SHARED, finder, finder_txn);
  probe_wait(1, finder_txn, PROBE_QUICK, "miss that found the failed ways");
  probe_expect(1, finder_txn, CORE_FILL_ERROR, "miss that found the failed ways");
  late = make_line(49, 'h900);
  probe_allow_error(late);
  probe_issue(2, CORE_RD_UNIQUE, late, late_txn);
  probe_wait(2, late_txn, PROBE_QUICK, "miss after the failure");
  probe_expect(2, late_txn, CORE_FILL_ERROR, "miss after the failure");
  require(u_bank.tracker_busy == '1, "error completions while every tracker is busy");

  // The waiter completes with the error once a tracker is free, and the held misses fill
  probe_wait(0, waiter_txn, PROBE_LIMIT, "miss that waited for a tracker");
  probe_expect(0, waiter_txn, CORE_FILL_ERROR, "miss that waited for a tracker");
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_wait(t % NUM_CORES, held_txn[t], PROBE_LIMIT, "miss allocated before the failure");
    probe_expect(t % NUM_CORES, held_txn[t], CORE_FILL_DATA, "miss allocated before the failure");
  end

  // Other cores read the filled lines, which they must see until the walk removes them
  $display("[%0d] reads of the lines filled into failed ways", cycle);
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_store(t % NUM_CORES, held[t]);
  end
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_allow_error(held[t]);
    probe_issue((t + 3) % NUM_CORES, CORE_RD_SHARED, held[t], read_txn[t]);
  end
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_wait((t + 3) % NUM_CORES, read_txn[t], PROBE_LIMIT, "read of a filled line");
  end
  failed_lines.delete();

  probe_settle();
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_gone(held[t], "line filled into a failed way");
  end
  check_ways_empty(40, TRACKERS_PER_BANK + 2, probe_group_ways(), -1, -1);
  probe_reports(earlier, WAY_GROUP_WAYS);

  // The lines come back from memory with the data stored into them
  $display("[%0d] reads after the walk", cycle);
  for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
    probe_request((t + 5) % NUM_CORES, CORE_RD_SHARED, held[t], CORE_FILL_ERROR,
                  "read of a walked line");
  end
  failed_lines.delete();
  probe_memory();
  check_capacity();
endtask

// ---------------------------------------------------------------------
// From a group whose ways have all failed to another group, and back

task automatic test_probe_move();
  line_addr_t warm    [WAYS];
  line_addr_t lines   [   $];
  int         txns    [   $];
  int         cores   [   $];
  line_addr_t back    [   2];
  int         back_txn[   2];
  int         earlier;
  int         way;
  int         txn;

  probe_begin();
  grant_m_pct      = 30;
  write_pct        = 20;
  writeback_pct    = 20;
  unique_pct       = 40;
  engine_delay_max = 40;
  max_outstanding  = 8;

  // Group 2 alone, with lines in cores and dirty lines
  $display("[%0d] group 2 alone", cycle);
  cfg.way_group_enable = PROBE_GROUPS;
  pulse_flush(~PROBE_GROUPS);
  wait_flush(20000, 1'b0);
  group_sleep = ~PROBE_GROUPS;
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  for (int i = 0; i < 4; i++) begin
    probe_request(i, CORE_RD_UNIQUE, make_line(30 + i, 'ha00), CORE_FILL_DATA, "warm unique read");
    probe_store(i, make_line(30 + i, 'ha00));
    probe_request(i + 4, CORE_RD_SHARED, make_line(34 + i, 'ha00), CORE_FILL_DATA, "warm read");
  end

  // Every way of group 2 fails
  earlier = seen_count(ERR_TAG_UE);
  probe_fail_ways(PROBE_SET, probe_group_ways(), warm);
  probe_request(0, CORE_RD_SHARED, make_line(PROBE_SET, 'h500), CORE_FILL_ERROR,
                "miss that found the failed ways");
  probe_request(1, CORE_RD_UNIQUE, make_line(60, 'h500), CORE_FILL_ERROR, "miss in another set");

  // Close group 2 while its walk runs. Misses wait from then on.
  $display("[%0d] closing group 2", cycle);
  cfg.way_group_enable = '0;
  @(posedge clk);
  for (int c = 0; c < 4; c++) begin
    lines.push_back(make_line(50 + c, 'hb00));
    cores.push_back(c);
    probe_issue(c, (c % 2 == 0) ? CORE_RD_SHARED : CORE_RD_UNIQUE, lines[$], txn);
    txns.push_back(txn);
  end
  wait_flush(200000, 1'b0);
  pulse_flush(PROBE_GROUPS);
  repeat (20) @(posedge clk);
  lines.push_back(make_line(54, 'hb00));
  cores.push_back(4);
  probe_issue(4, CORE_RD_UNIQUE, lines[$], txn);
  txns.push_back(txn);
  wait_flush(200000, 1'b0);
  for (int i = 30; i < 38; i++) begin
    probe_gone(make_line(i, 'ha00), "line of the closed group");
  end

  // Sleep group 2, then wake and clear group 0
  $display("[%0d] waking group 0", cycle);
  group_sleep = '1;
  repeat (2) @(posedge clk);
  group_sleep = 4'b1110;
  repeat (2) @(posedge clk);
  lines.push_back(make_line(55, 'hb00));
  cores.push_back(5);
  probe_issue(5, CORE_RD_SHARED, lines[$], txn);
  txns.push_back(txn);
  wait_flush(20000, 1'b0);
  foreach (txns[i]) begin
    if (probe_done[cores[i]][txns[i]]) begin
      fail($sformatf(
           "miss %h completed with %s before a group opened",
           lines[i],
           probe_kind[cores[i]][txns[i]].name()
           ));
    end
  end

  // Open group 0 with one miss just before and one just after
  lines.push_back(make_line(56, 'hb00));
  cores.push_back(6);
  probe_issue(6, CORE_RD_UNIQUE, lines[$], txn);
  txns.push_back(txn);
  @(posedge clk);
  cfg.way_group_enable = 4'b0001;
  lines.push_back(make_line(57, 'hb00));
  cores.push_back(7);
  probe_issue(7, CORE_RD_SHARED, lines[$], txn);
  txns.push_back(txn);
  foreach (txns[i]) begin
    probe_wait(cores[i], txns[i], PROBE_LIMIT, "miss waiting for group 0");
    probe_expect(cores[i], txns[i], CORE_FILL_DATA, "miss waiting for group 0");
  end
  drain(20000);
  foreach (lines[i]) begin
    find_way(lines[i], way);
    if (way / WAY_GROUP_WAYS != 0) begin
      fail($sformatf("miss %h placed in way %0d outside group 0", lines[i], way));
    end
  end

  // Traffic in group 0 never fails
  $display("[%0d] traffic in group 0", cycle);
  make_pool(50, 12, 6);
  issuing = '1;
  repeat (3000) @(posedge clk);
  drain(20000);
  check_ways_empty(0, PROBE_SET, probe_group_ways(), -1, -1);
  check_ways_empty(PROBE_SET + 1, 64 - PROBE_SET - 1, probe_group_ways(), -1, -1);

  // Back to group 2, whose failed ways stay out of service until reset
  $display("[%0d] back to group 2", cycle);
  cfg.way_group_enable = '0;
  @(posedge clk);
  back[0] = make_line(70, 'hc00);
  back[1] = make_line(71, 'hc00);
  foreach (back[i]) begin
    probe_allow_error(back[i]);
    probe_issue(i, (i == 0) ? CORE_RD_SHARED : CORE_RD_UNIQUE, back[i], back_txn[i]);
  end
  pulse_flush(4'b0001);
  wait_flush(200000, 1'b0);
  group_sleep = '1;
  repeat (2) @(posedge clk);
  group_sleep = ~PROBE_GROUPS;
  wait_flush(20000, 1'b0);
  foreach (back[i]) begin
    if (probe_done[i][back_txn[i]]) begin
      fail($sformatf("miss %h completed before group 2 opened", back[i]));
    end
  end
  cfg.way_group_enable = PROBE_GROUPS;
  foreach (back[i]) begin
    probe_wait(i, back_txn[i], PROBE_LIMIT, "miss woken by the opening of a failed group");
    probe_expect(i, back_txn[i], CORE_FILL_ERROR, "miss woken by the opening of a failed group");
  end
  probe_request(2, CORE_RD_SHARED, make_line(72, 'hc00), CORE_FILL_ERROR,
                "miss in the reopened failed group");
  failed_lines.delete();
  probe_settle();
  probe_reports(earlier, WAY_GROUP_WAYS);
  probe_memory();
  check_capacity();
endtask

// ---------------------------------------------------------------------
// Requests of several cores to one line while every open way has failed

task automatic test_probe_same_line();
  for (int round = 0; round < 4; round++) begin
    probe_same_line_round(round);
  end
  probe_backpressure();
endtask

// Round 0 finds the failed ways first with another line, rounds 1 and 2 with the pair itself,
// and round 3 does so with all four groups open and every way failed
task automatic probe_same_line_round(int round);
  line_addr_t                  warm         [WAYS];
  logic       [WAY_GROUPS-1:0] groups;
  line_addr_t                  line;
  int                          first_core;
  int                          second_core;
  int                          first_txn;
  int                          second_txn;
  int                          earlier;
  int                          homes_before;
  int                          planted;

  groups = (round == 3) ? 4'b1111 : PROBE_GROUPS;
  probe_reset(groups);
  $display("[%0d] round %0d: RdShared and RdUnique of one line in groups %b", cycle, round, groups);
  if (round == 3) begin
    fill_set(PROBE_SET, 'h300, warm);
  end else begin
    probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  end
  earlier = seen_count(ERR_TAG_UE);
  probe_fail_ways(PROBE_SET, ways_of_groups(groups), warm);
  planted = $countones(ways_of_groups(groups));
  homes_before = home_requests;
  if (round == 0) begin
    probe_request(7, CORE_RD_SHARED, make_line(PROBE_SET, 'h4ff), CORE_FILL_ERROR,
                  "miss that found the failed ways");
  end

  // The pair goes in the same cycle, except in round 2
  line = make_line((round == 0) ? PROBE_SET + 3 : PROBE_SET, 'h500 + round);
  first_core = (round == 2) ? 2 : 0;
  second_core = (round == 2) ? 3 : 1;
  probe_allow_error(line);
  probe_allow_error(line);
  probe_issue(first_core, (round == 2) ? CORE_RD_UNIQUE : CORE_RD_SHARED, line, first_txn);
  if (round == 2) begin
    @(posedge clk);
  end
  probe_issue(second_core, (round == 2) ? CORE_RD_SHARED : CORE_RD_UNIQUE, line, second_txn);
  probe_wait(first_core, first_txn, PROBE_LIMIT, "first request of the line");
  probe_wait(second_core, second_txn, PROBE_LIMIT, "second request of the line");
  probe_expect(first_core, first_txn, CORE_FILL_ERROR, "first request of the line");
  probe_expect(second_core, second_txn, CORE_FILL_ERROR, "second request of the line");
  repeat (10) @(posedge clk);
  if (u_bank.queue_valid != '0) begin
    fail($sformatf("conflict queue %b still holds entries after both completed", u_bank.queue_valid
         ));
  end
  if (home_requests != homes_before) begin
    fail("home request after every open way failed");
  end
  failed_lines.delete();
  probe_settle();
  probe_reports(earlier, planted);
  check_capacity();
endtask

// Error completions wait for room in the response queue, then all leave
task automatic probe_backpressure();
  line_addr_t warm    [     WAYS];
  line_addr_t lines   [NUM_CORES];
  int         txns    [NUM_CORES];
  int         earlier;

  probe_reset(PROBE_GROUPS);
  $display("[%0d] error completions behind a stopped response output", cycle);
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  earlier = seen_count(ERR_TAG_UE);
  probe_fail_ways(PROBE_SET, probe_group_ways(), warm);
  probe_request(7, CORE_RD_SHARED, make_line(PROBE_SET, 'h4ff), CORE_FILL_ERROR,
                "miss that found the failed ways");

  rsp_ready_pct = 0;
  repeat (2) @(posedge clk);
  for (int c = 0; c < NUM_CORES; c++) begin
    lines[c] = (c < 4) ? make_line(PROBE_SET + 1, 'h600) : make_line(PROBE_SET + c, 'h600 + c);
    probe_allow_error(lines[c]);
    probe_issue(c, (c % 2 == 0) ? CORE_RD_SHARED : CORE_RD_UNIQUE, lines[c], txns[c]);
  end
  repeat (PROBE_QUICK) @(posedge clk);
  for (int c = 0; c < NUM_CORES; c++) begin
    if (probe_done[c][txns[c]]) begin
      fail($sformatf("core %0d completed while the response output was stopped", c));
    end
  end
  rsp_ready_pct = 100;
  for (int c = 0; c < NUM_CORES; c++) begin
    probe_wait(c, txns[c], PROBE_QUICK, "error completion after the output restarted");
    probe_expect(c, txns[c], CORE_FILL_ERROR, "error completion after the output restarted");
  end
  failed_lines.delete();
  probe_settle();
  probe_reports(earlier, WAY_GROUP_WAYS);
  check_capacity();
endtask

// ---------------------------------------------------------------------
// Hits, writebacks and hints on lines of the failed ways that the walk has not reached yet

localparam int PROBE_HIGH_SET = cfg_sets(SIZE) - 4;

task automatic test_probe_hit();
  line_addr_t warm    [WAYS];
  line_addr_t dirty;
  line_addr_t shared;
  line_addr_t written;
  line_addr_t hinted;
  int         earlier;
  int         txn;

  probe_reset(PROBE_GROUPS);
  grant_s_pct = 100;

  // Lines of group 2 in sets that the walk reaches last
  $display("[%0d] lines of group 2 in the top sets", cycle);
  dirty   = make_line(PROBE_HIGH_SET, 'hc00);
  shared  = make_line(PROBE_HIGH_SET + 1, 'hc01);
  written = make_line(PROBE_HIGH_SET + 2, 'hc02);
  hinted  = make_line(PROBE_HIGH_SET + 3, 'hc03);
  probe_request(3, CORE_RD_UNIQUE, dirty, CORE_FILL_DATA, "warm unique read");
  probe_store(3, dirty);
  probe_request(4, CORE_RD_SHARED, shared, CORE_FILL_DATA, "warm read");
  probe_request(5, CORE_RD_SHARED, shared, CORE_FILL_DATA, "warm read");
  probe_request(2, CORE_RD_UNIQUE, written, CORE_FILL_DATA, "warm unique read");
  probe_store(2, written);
  probe_request(6, CORE_RD_SHARED, hinted, CORE_FILL_DATA, "warm read");

  // Every way of group 2 fails
  probe_warm(PROBE_SET, 'h300, WAY_GROUP_WAYS, warm);
  earlier = seen_count(ERR_TAG_UE);
  probe_fail_ways(PROBE_SET, probe_group_ways(), warm);
  probe_request(0, CORE_RD_SHARED, make_line(PROBE_SET, 'h500), CORE_FILL_ERROR,
                "miss that found the failed ways");

  // Hits ahead of the walk are served as usual
  $display("[%0d] hits ahead of the walk", cycle);
  probe_request(6, CORE_RD_SHARED, dirty, CORE_FILL_DATA, "read hit on a line modified in a core");
  probe_request(0, CORE_RD_UNIQUE, dirty, CORE_FILL_DATA, "unique hit on a modified line");
  probe_request(2, CORE_WB_DIRTY, written, CORE_FILL_WB_COMP, "writeback");
  probe_request(7, CORE_RD_SHARED, written, CORE_FILL_DATA, "read hit on a written back line");
  probe_request(1, CORE_RD_SHARED, shared, CORE_FILL_DATA, "read hit on a shared line");
  start_request(6, CORE_EVICT_CLEAN, hinted, 1'b0, txn);
  repeat (20) @(posedge clk);

  // The specification leaves open whether an Upgrade of a shared line completes here
  probe_allow_error(shared);
  probe_issue(4, CORE_UPGRADE, shared, txn);
  probe_wait(4, txn, PROBE_LIMIT, "Upgrade of a shared line");
  $display("  Upgrade of a line held in S completed with %s", probe_kind[4][txn].name());
  if ((probe_kind[4][txn] == CORE_FILL_ERROR) && (state_of(4, shared) != CORE_S)) begin
    fail("core lost its shared copy to an Upgrade completed with an error");
  end
  if (flush_busy == 1'b0) begin
    fail("walk ended before the hits, so they did not meet it");
  end
  failed_lines.delete();

  // The walk takes the lines and their copies, and later reads fail
  probe_settle();
  probe_gone(dirty, "line of a failed way");
  probe_gone(shared, "line of a failed way");
  probe_gone(written, "line of a failed way");
  probe_gone(hinted, "line of a failed way");
  probe_request(5, CORE_RD_SHARED, dirty, CORE_FILL_ERROR, "read after the walk");
  probe_request(6, CORE_RD_UNIQUE, written, CORE_FILL_ERROR, "unique read after the walk");
  failed_lines.delete();
  probe_settle();
  probe_reports(earlier, WAY_GROUP_WAYS);
  probe_memory();
  check_capacity();
endtask
