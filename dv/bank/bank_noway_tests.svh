// Misses with no way left to allocate

// Cycles allowed for an error completion and for a served miss
localparam int NOWAY_BOUND = 200;
localparam int SERVED_BOUND = 2000;

typedef logic [WAYS-1:0][63:0] set_tags_t;
typedef logic [WAY_GROUPS-1:0][63:0] set_dirs_t;

bit watch_home;
int home_offers;
int error_completions;
int error_flags;

always @(posedge clk) begin
  if (!rst && watch_home && home_req.valid) begin
    home_offers++;
    if (home_offers == 1) begin
      fail($sformatf(
           "home request %s for %h while every open way has failed",
           home_req.hdr.msg_type.name(),
           home_req.hdr.addr
           ));
    end
  end
  if (!rst && rsp.valid && rsp.ready && (rsp.kind == CORE_FILL_ERROR)) begin
    error_completions++;
    error_flags += rsp.error ? 1 : 0;
    $display("[%0d] core %0d txn %0d completed with CORE_FILL_ERROR, error %0b", cycle, rsp.core,
             rsp.txn, rsp.error);
  end
end

// Give each listed way of a set a double-bit tag error
task automatic break_tags(int set, way_mask_t ways);
  for (int w = 0; w < WAYS; w++) begin
    if (ways[w]) begin
      flip_tag(set, w, 0);
      flip_tag(set, w, 1);
    end
  end
endtask

task automatic read_set(int set, output set_tags_t tags, output set_dirs_t dirs);
  peek_set = set;
  @(negedge clk);
  @(negedge clk);
  for (int w = 0; w < WAYS; w++) begin
    tags[w] = tag_words[w];
  end
  for (int g = 0; g < WAY_GROUPS; g++) begin
    dirs[g] = dir_words[g];
  end
endtask

task automatic check_set_unchanged(int set, set_tags_t tags, set_dirs_t dirs);
  set_tags_t now_tags;
  set_dirs_t now_dirs;
  read_set(set, now_tags, now_dirs);
  for (int w = 0; w < WAYS; w++) begin
    if (now_tags[w] != tags[w]) begin
      fail($sformatf(
           "tag word of set %0d way %0d changed from %h to %h", set, w, tags[w], now_tags[w]));
    end
  end
  for (int g = 0; g < WAY_GROUPS; g++) begin
    if (now_dirs[g] != dirs[g]) begin
      fail($sformatf("directory word of set %0d group %0d changed", set, g));
    end
  end
endtask

// Send a miss that has no way to allocate and expect an error completion with no other effect
task automatic expect_noway(int c, core_op_e op, line_addr_t line);
  int        txn;
  int        offers;
  int        completions;
  int        flags;
  longint    start;
  set_tags_t tags;
  set_dirs_t dirs;

  read_set(set_of_line(line), tags, dirs);
  failed_lines[line] = 1;
  offers = home_offers;
  completions = error_completions;
  flags = error_flags;
  start = cycle;
  start_request(c, op, line, 1'b0, txn);
  finish_within(c, txn, NOWAY_BOUND);
  if (failed_lines[line] != 0) begin
    fail($sformatf("core %0d %s for %h not completed with CORE_FILL_ERROR", c, op.name(), line));
  end else begin
    $display("[%0d] core %0d %s for %h (set %0d) answered in %0d cycles", cycle, c, op.name(),
             line, set_of_line(line), cycle - start);
  end
  failed_lines.delete(line);
  if (error_flags - flags != error_completions - completions) begin
    fail($sformatf("error completion for %h without the error flag", line));
  end
  if (home_offers != offers) begin
    fail($sformatf("home request sent for %h", line));
  end
  if (node_state.exists(line) || any_core_holds(line)) begin
    fail($sformatf("line %h held after an error completion", line));
  end
  check_set_unchanged(set_of_line(line), tags, dirs);
endtask

// Send a miss that must be served, and return the way it filled
task automatic expect_served(int c, core_op_e op, line_addr_t line, output int way);
  int txn;
  start_request(c, op, line, 1'b0, txn);
  finish_within(c, txn, SERVED_BOUND);
  if (!node_state.exists(line) || (state_of(c, line) == CORE_I)) begin
    fail($sformatf("core %0d %s for %h not served", c, op.name(), line));
  end
  find_way(line, way);
  $display("[%0d] core %0d %s for %h filled way %0d", cycle, c, op.name(), line, way);
endtask

// A second core reads a held line, which must hit
task automatic expect_hit(int c, line_addr_t line);
  int requests;
  int txn;
  requests = home_requests;
  start_request(c, CORE_RD_SHARED, line, 1'b0, txn);
  finish_within(c, txn, SERVED_BOUND);
  if (home_requests != requests) begin
    fail($sformatf("read of %h by core %0d sent a home request", line, c));
  end
  if (state_of(c, line) == CORE_I) begin
    fail($sformatf("read of %h by core %0d not filled", line, c));
  end
  $display("[%0d] core %0d hit %h", cycle, c, line);
endtask

// Close every group but group 2 and put the others to sleep
task automatic open_group_2_alone();
  cfg.way_group_enable = 4'b0100;
  pulse_flush(4'b1011);
  wait_flush(20000, 1'b0);
  group_sleep = 4'b1011;
  repeat (4) @(posedge clk);
endtask

task automatic check_tag_ue_count(int earlier, int words);
  if (seen_count(ERR_TAG_UE) != earlier + words) begin
    fail($sformatf(
         "%0d ERR_TAG_UE counts for %0d failed words", seen_count(ERR_TAG_UE) - earlier, words));
  end
endtask

// The bank holds no work and shows no activity for a while
task automatic check_quiet(int cycles);
  wait_idle(20000);
  if ((outstanding() != 0) || (answers.size() != 0) || home_rsp.valid) begin
    fail("requests still pending after the error completions");
  end
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    if (!idle || rsp.valid || home_req.valid || err.valid || flush_busy) begin
      fail($sformatf("bank active %0d cycles after it went idle", i));
      return;
    end
  end
  $display("[%0d] bank idle for %0d cycles", cycle, cycles);
endtask

task automatic test_tag_ue_noway();
  line_addr_t line_a;
  line_addr_t line_b;
  line_addr_t line_c;
  line_addr_t line_d;
  line_addr_t line_e;
  line_addr_t line_f;
  line_addr_t line_g;
  int         earlier;
  int         way;
  int         requests;

  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_UE] = 1'b1;
  rsp_ready_pct = 100;
  line_a = make_line(60, 'h510);
  line_b = make_line(61, 'h511);
  line_c = make_line(62, 'h512);
  line_d = make_line(70, 'h520);
  line_e = make_line(71, 'h521);
  line_f = make_line(80, 'h530);
  line_g = make_line(81, 'h531);

  // Group 2 alone open, all four of its ways failed in one set
  $display("[%0d] case 1: group 2 alone, ways 8 to 11 of set %0d failed", cycle, set_of_line(line_a
           ));
  open_group_2_alone();
  earlier  = seen_count(ERR_TAG_UE);
  requests = home_requests;
  break_tags(set_of_line(line_a), ways_of_groups(4'b0100));
  watch_home = 1'b1;
  expect_noway(0, CORE_RD_SHARED, line_a);
  expect_report(ERR_TAG_UE, line_a, earlier);

  // The failed ways are out of service in every set, during and after their walks
  expect_noway(1, CORE_RD_SHARED, line_b);
  wait_flush(200000, 1'b0);
  expect_noway(2, CORE_RD_UNIQUE, line_c);
  check_tag_ue_count(earlier, WAY_GROUP_WAYS);
  watch_home = 1'b0;
  if (home_requests != requests) begin
    fail($sformatf("%0d home requests in case 1", home_requests - requests));
  end

  // Opening group 0 serves the same misses there
  $display("[%0d] case 2: groups 0 and 2 open", cycle);
  group_sleep = 4'b1010;
  wait_flush(20000, 1'b0);
  cfg.way_group_enable = 4'b0101;
  earlier = seen_count(ERR_TAG_UE);
  expect_served(0, CORE_RD_SHARED, line_a, way);
  if (way / WAY_GROUP_WAYS != 0) begin
    fail($sformatf("%h filled way %0d outside group 0", line_a, way));
  end
  expect_hit(3, line_a);
  expect_served(1, CORE_RD_SHARED, line_b, way);
  if (way / WAY_GROUP_WAYS != 0) begin
    fail($sformatf("%h filled way %0d outside group 0", line_b, way));
  end
  expect_served(2, CORE_RD_UNIQUE, line_c, way);
  if (way / WAY_GROUP_WAYS != 0) begin
    fail($sformatf("%h filled way %0d outside group 0", line_c, way));
  end
  drain(20000);
  check_tag_ue_count(earlier, 0);
  check_capacity();

  // Every way of a set failed with all groups open
  $display("[%0d] case 3: bank reset, all groups open, every way of set %0d failed", cycle,
           set_of_line(line_d));
  cfg.way_group_enable = '1;
  reset_bank();
  earlier  = seen_count(ERR_TAG_UE);
  requests = home_requests;
  break_tags(set_of_line(line_d), '1);
  watch_home = 1'b1;
  expect_noway(4, CORE_RD_UNIQUE, line_d);
  expect_report(ERR_TAG_UE, line_d, earlier);
  expect_noway(5, CORE_UPGRADE, line_e);
  expect_noway(6, CORE_RD_SHARED, line_d);
  wait_flush(400000, 1'b0);
  expect_noway(7, CORE_RD_SHARED, line_e);
  check_tag_ue_count(earlier, WAYS);
  check_quiet(500);
  watch_home = 1'b0;
  if (home_requests != requests) begin
    fail($sformatf("%0d home requests in case 3", home_requests - requests));
  end

  // One good way left in the only open group
  $display("[%0d] case 4: bank reset, group 2 alone, ways 8 to 10 of set %0d failed", cycle,
           set_of_line(line_f));
  reset_bank();
  open_group_2_alone();
  earlier = seen_count(ERR_TAG_UE);
  break_tags(set_of_line(line_f), way_mask_t'(7) << (2 * WAY_GROUP_WAYS));
  expect_served(0, CORE_RD_SHARED, line_f, way);
  if (way != 3 * WAY_GROUP_WAYS - 1) begin
    fail($sformatf(
         "%h filled way %0d, expected the one good way %0d", line_f, way, 3 * WAY_GROUP_WAYS - 1));
  end
  expect_hit(1, line_f);
  expect_served(2, CORE_RD_UNIQUE, line_g, way);
  if (way != 3 * WAY_GROUP_WAYS - 1) begin
    fail($sformatf(
         "%h filled way %0d, expected the one good way %0d", line_g, way, 3 * WAY_GROUP_WAYS - 1));
  end
  wait_flush(200000, 1'b0);
  drain(20000);
  check_tag_ue_count(earlier, 3);
  $display("  %0d error completions, %0d with the error flag", error_completions, error_flags);
  report_counts();
endtask
