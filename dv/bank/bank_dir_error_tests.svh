// Directory group word error tests, included in the testbench module

// Flip two data bits of one way's directory word, the bits of cores 0 and 1
task automatic break_dir(line_addr_t line, int way);
  flip_dir(set_of_line(line), way, 0);
  flip_dir(set_of_line(line), way, 1);
endtask

task automatic require_same_group(line_addr_t written, line_addr_t broken);
  int written_way;
  int broken_way;
  find_way(written, written_way);
  find_way(broken, broken_way);
  if ((written_way < 0) || (broken_way < 0) || (written_way == broken_way) ||
      (written_way / WAY_GROUP_WAYS != broken_way / WAY_GROUP_WAYS)) begin
    fail($sformatf("ways %0d and %0d are not two ways of one group", written_way, broken_way));
  end
endtask

// The line must have been reported once, written back and taken from its cores
task automatic check_recovered(line_addr_t line, core_mask_t holders, int earlier,
                               int writebacks_before);
  expect_report(ERR_DIR_UE, line, earlier);
  if (seen_count(ERR_DIR_UE) > earlier + 1) begin
    fail($sformatf("%0d directory error reports for one word", seen_count(ERR_DIR_UE) - earlier));
  end
  if (!pushed_lines.exists(line) || (writebacks == writebacks_before)) begin
    fail($sformatf("line %h with a directory error not written back", line));
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    if (holders[c] && (state_of(c, line) != CORE_I)) begin
      fail($sformatf("core %0d kept line %h after its directory error", c, line));
    end
  end
endtask

task automatic test_dir_group_ue();
  line_addr_t    broken;
  line_addr_t    written;
  int            way;
  int            txn;
  int            earlier;
  int            writebacks_before;
  int            requests_before;
  snoop_answer_t answer;

  grant_s_pct   = 100;
  grant_m_pct   = 0;
  rsp_ready_pct = 100;
  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_DIR_UE] = 1'b1;

  // Fill of another way of the group
  $display("[%0d] fill into the group of a word with a double-bit error", cycle);
  broken  = make_line(70, 'hb00);
  written = make_line(70, 'ha00);
  single_request(0, CORE_RD_SHARED, broken, 1'b0);
  single_request(1, CORE_RD_SHARED, broken, 1'b0);
  find_way(broken, way);

  home_delay_min  = 200;
  home_delay_max  = 200;
  requests_before = home_requests;
  start_request(2, CORE_RD_SHARED, written, 1'b0, txn);
  while (home_requests == requests_before) begin
    @(posedge clk);
  end
  $display("[%0d] error planted in way %0d while the fill is outstanding", cycle, way);
  break_dir(broken, way);
  pushed_lines.delete(broken);
  earlier           = seen_count(ERR_DIR_UE);
  writebacks_before = writebacks;
  finish_request(2, txn);
  home_delay_min = 4;
  home_delay_max = 30;
  require_same_group(written, broken);
  if (seen_count(ERR_DIR_UE) != earlier) begin
    fail("fill reported the error of another way");
  end

  $display("[%0d] read of the failed way", cycle);
  single_request(3, CORE_RD_SHARED, broken, 1'b0);
  check_recovered(broken, 8'b0000_0011, earlier, writebacks_before);
  drain(5000);

  // Snoop finish pass on another way of the group
  $display("[%0d] snoop finish in the group of a word with a double-bit error", cycle);
  broken  = make_line(71, 'hb00);
  written = make_line(71, 'ha00);
  single_request(0, CORE_RD_SHARED, broken, 1'b0);
  single_request(1, CORE_RD_SHARED, broken, 1'b0);
  single_request(2, CORE_RD_UNIQUE, written, 1'b0);
  find_way(broken, way);
  require_same_group(written, broken);

  engine_delay_min = 100;
  engine_delay_max = 100;
  send_snoop(written, 1'b0, 70);
  while (!engine_snooped.exists(
      written
  )) begin
    @(posedge clk);
  end
  $display("[%0d] error planted in way %0d while the owner is snooped", cycle, way);
  break_dir(broken, way);
  pushed_lines.delete(broken);
  earlier           = seen_count(ERR_DIR_UE);
  writebacks_before = writebacks;
  wait_snoop_answer(written, 1000, answer);
  engine_delay_min = 1;
  engine_delay_max = 12;
  if (answer.hdr.state != STATE_S) begin
    fail($sformatf("SnpShared answered %s", answer.hdr.state.name()));
  end
  if (seen_count(ERR_DIR_UE) != earlier) begin
    fail("snoop reported the error of another way");
  end

  $display("[%0d] read of the failed way", cycle);
  single_request(3, CORE_RD_SHARED, broken, 1'b0);
  check_recovered(broken, 8'b0000_0011, earlier, writebacks_before);
  drain(5000);

  // Walker clearing a clean line below the failed way
  $display("[%0d] walker clear in the group of a word with a double-bit error", cycle);
  written = make_line(72, 'ha00);
  broken  = make_line(72, 'hb00);
  single_request(0, CORE_RD_SHARED, written, 1'b0);
  single_request(0, CORE_EVICT_CLEAN, written, 1'b0);
  single_request(0, CORE_RD_SHARED, broken, 1'b0);
  single_request(1, CORE_RD_SHARED, broken, 1'b0);
  repeat (10) @(posedge clk);
  find_way(broken, way);
  require_same_group(written, broken);
  break_dir(broken, way);
  pushed_lines.delete(broken);
  earlier              = seen_count(ERR_DIR_UE);
  writebacks_before    = writebacks;
  cfg.way_group_enable = ~(WAY_GROUPS'(1) << (way / WAY_GROUP_WAYS));
  pulse_flush(WAY_GROUPS'(1) << (way / WAY_GROUP_WAYS));
  wait_flush(200000, 1'b0);
  drain(20000);
  check_recovered(broken, 8'b0000_0011, earlier, writebacks_before);
endtask
