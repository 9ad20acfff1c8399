// Cache bank test sequences, included in the testbench module

// Counters read from the bank for coverage reports only
int lookups;
int read_lookups;
int queue_inserts;
int merges;
int writeback_waits;
int set_stalls;
bit count_events;

always @(posedge clk) begin
  if (!rst && count_events) begin
    if (u_bank.u_pipe.op_r.valid && (u_bank.u_pipe.op_r.kind == PASS_LOOKUP)) begin
      lookups++;
      if (u_bank.u_pipe.op_r.req.op != CORE_EVICT_CLEAN) begin
        read_lookups++;
      end
    end
    if (u_bank.queue_insert_valid) begin
      queue_inserts++;
      if (u_bank.queue_insert_wait == WAIT_WB) begin
        writeback_waits++;
      end
    end
    if (u_bank.merge_valid) begin
      merges++;
    end
    if (!u_bank.u_pipe.op_a.valid && ((|u_bank.head_valid) || (|u_bank.queue_ready))) begin
      set_stalls++;
    end
  end
end

task automatic run_traffic(int cycles);
  issuing = '1;
  repeat (cycles) @(posedge clk);
  drain(20000);
endtask

task automatic report_counts();
  $display("  fills %0d, home requests %0d, retries %0d, engine requests %0d", fills,
           home_requests, retries_sent, engine_requests);
  $display("  evictions %0d (writebacks %0d, clean reports %0d, in request %0d)", evictions,
           writebacks, clean_reports, victims_in_request);
  $display("  queue inserts %0d (writeback waits %0d), merges %0d, blocked issue cycles %0d",
           queue_inserts, writeback_waits, merges, set_stalls);
endtask

task automatic require(bit condition, string what);
  if (!condition) begin
    fail($sformatf("coverage: %s did not occur", what));
  end
endtask

// ---------------------------------------------------------------------
// Hits: unloaded latency, then a stream of hits from every core

task automatic test_hits();
  int     misses;
  longint start;
  int     stream_fills;
  int     stream_lookups;

  grant_s_pct   = 100;
  rsp_ready_pct = 100;
  for (int s = 0; s < 32; s++) begin
    pool.push_back(make_line(10 + s, 'h200));
  end

  $display("[%0d] warming %0d lines", cycle, pool.size());
  foreach (pool[i]) begin
    single_request(0, CORE_RD_SHARED, pool[i], 1'b0);
  end
  misses = home_requests;

  $display("[%0d] unloaded hits", cycle);
  for (int c = 1; c < NUM_CORES; c++) begin
    foreach (pool[i]) begin
      if (i % 4 == c % 4) begin
        single_request(c, CORE_RD_SHARED, pool[i], 1'b1);
      end
    end
  end
  if (home_requests != misses) begin
    fail("a hit went to the home");
  end
  $display("  hit latency from acceptance to response: min %0d, max %0d, mean %0.2f cycles",
           latency_min, latency_max, real'(latency_sum) / real'(hits_measured));
  if (latency_max > 7) begin
    fail($sformatf("hit latency %0d cycles over the 7-cycle bank budget", latency_max));
  end

  // Readers drop their copies, so every core keeps reading hits
  $display("[%0d] streaming hits from every core", cycle);
  upgrade_pct     = 0;
  unique_pct      = 0;
  evict_pct       = 100;
  write_pct       = 0;
  issue_pct       = 100;
  max_outstanding = TXNS;
  count_events    = 1'b1;
  lookups         = 0;
  read_lookups    = 0;
  stream_fills    = fills;
  start           = cycle;
  issuing         = '1;
  repeat (4000) @(posedge clk);
  stream_fills   = fills - stream_fills;
  stream_lookups = read_lookups;
  drain(5000);
  $display("  %0d hits in %0d cycles (%0.3f lines per cycle), %0d read lookups", stream_fills,
           cycle - start, real'(stream_fills) / 4000.0, stream_lookups);
  $display("  tag slots per hit %0.3f", real'(stream_lookups) / real'(stream_fills));
  if (home_requests != misses) begin
    fail("a streaming hit went to the home");
  end
  if (stream_lookups > stream_fills + NUM_CORES * TXNS) begin
    fail("hits took more than one tag slot each");
  end
endtask

// ---------------------------------------------------------------------
// Misses, merges, fills, victims and retries

task automatic test_misses();
  evict_pct    = 30;
  retry_pct    = 15;
  fail_pct     = 2;
  grant_s_pct  = 20;
  count_events = 1'b1;
  make_pool(100, 3, 24);
  make_pool(200, 8, 3);

  // Backpressure and delays differ from seed to seed
  rsp_ready_pct    = between(40, 100);
  home_ready_pct   = between(40, 100);
  wb_ready_pct     = between(30, 100);
  engine_ready_pct = between(40, 100);
  ack_delay_max    = between(1, 20);
  $display("[%0d] random misses over %0d lines (ready %0d%% rsp, %0d%% home, %0d%% wb)", cycle,
           pool.size(), rsp_ready_pct, home_ready_pct, wb_ready_pct);
  run_traffic(20000);
  report_counts();

  // Stop draining every output until the buffers fill, then drain at full rate
  $display("[%0d] outputs stalled", cycle);
  issuing          = '1;
  issue_pct        = 60;
  rsp_ready_pct    = 0;
  home_ready_pct   = 0;
  wb_ready_pct     = 0;
  engine_ready_pct = 0;
  repeat (2000) @(posedge clk);
  $display("  held: response queue %0d, conflict queue %b, trackers %b, victim register %0d",
           u_bank.rsp_count, u_bank.queue_valid, u_bank.tracker_busy, u_bank.u_victim.valid);
  $display("[%0d] outputs released", cycle);
  rsp_ready_pct    = 100;
  home_ready_pct   = 100;
  wb_ready_pct     = 100;
  engine_ready_pct = 100;
  issue_pct        = 30;
  drain(20000);

  // Reset in the middle of traffic, with a request waiting as it ends
  $display("[%0d] reset in mid-traffic", cycle);
  issuing = '1;
  repeat (3000) @(posedge clk);
  issuing = '0;
  @(negedge clk);
  reset_bank_with_request(make_line(100, 'h100));
  issuing = '1;
  repeat (3000) @(posedge clk);
  drain(20000);
  require(evictions > 0, "eviction");
  require(writebacks > 0, "dirty victim");
  require(clean_reports > 0, "clean victim report");
  require(victims_in_request > 0, "victim address in a request");
  require(retries_sent > 0, "retry");
  require(merges > 0, "merged read");
  require(engine_requests > 0, "back-invalidation");
endtask

task automatic reset_bank_with_request(line_addr_t line);
  longint released;
  rst = 1'b1;
  repeat (3) @(posedge clk);
  clear_models();
  for (int c = 0; c < NUM_CORES; c++) begin
    present[c] = PRESENT_IDLE;
    req.valid[c] <= 1'b0;
    req.wake[c] <= 1'b0;
    req.fill_ack_valid[c] <= 1'b0;
  end
  home_rsp.valid    <= 1'b0;
  engine.done_valid <= 1'b0;
  sent_valid <= 1'b0;
  wb_valid = '0;
  wb_done  = '0;
  @(posedge clk);

  // Shut the RAMs down while the inputs are quiet, as the power manager does at cache off
  ram_shutdown = 1'b1;
  repeat (4) @(posedge clk);

  // The request is on the channel in the first cycle after reset
  out_valid[0][0]   = 1'b1;
  out_op[0][0]      = CORE_RD_SHARED;
  out_line[0][0]    = line;
  out_measure[0][0] = 1'b0;
  line_txn[0][line] = 0;
  present[0]        = PRESENT_VALID;
  present_txn[0]    = '0;
  req.valid[0] <= 1'b1;
  req.wake[0]  <= 1'b1;
  req.op[0]    <= CORE_RD_SHARED;
  req.txn[0]   <= '0;
  req.addr[0]  <= line;
  rst <= 1'b0;
  ram_shutdown <= 1'b0;
  released = cycle;
  while (!init_done) begin
    @(posedge clk);
    if (req.ready[0] && !init_done) begin
      fail("request taken before the bank finished its reset walk");
    end
  end
  $display("[%0d] bank initialized %0d cycles after reset", cycle, cycle - released);
  finish_request(0, 0);
endtask

// ---------------------------------------------------------------------
// Conflicts, wake-ups and same-set hazards

task automatic test_conflicts();
  issue_pct                   = 40;
  max_outstanding             = 8;
  write_pct                   = 20;
  writeback_pct               = 50;
  evict_pct                   = 30;
  retry_pct                   = 10;
  wb_hold_min                 = 20;
  wb_hold_max                 = 100;
  engine_delay_max            = 30;
  home_delay_min              = 10;
  home_delay_max              = 60;
  illegal_pct                 = 1;
  expect_err[ERR_CORE_OPCODE] = 1'b1;
  count_events                = 1'b1;
  make_pool(300, 1, 20);
  make_pool(301, 1, 3);
  make_pool(302, 1, 2);

  $display("[%0d] contended traffic over %0d lines", cycle, pool.size());
  run_traffic(20000);
  report_counts();
  require(queue_inserts > 0, "conflict queue wait");
  require(writeback_waits > 0, "wait on a writeback entry");
  require(merges > 0, "merged read");
  require(set_stalls > 0, "same-set stall");
  require(err_seen.exists(ERR_CORE_OPCODE), "illegal opcode");

  // One core evicts a line and reads it again at once
  $display("[%0d] hint followed by a read of the same line", cycle);
  for (int i = 0; i < 20; i++) begin
    line_addr_t line;
    line = pool[i%pool.size()];
    if (state_of(0, line) == CORE_I) begin
      single_request(0, CORE_RD_SHARED, line, 1'b0);
    end
    if ((state_of(0, line) == CORE_S) || (state_of(0, line) == CORE_E)) begin
      present[0]          = PRESENT_WAKE;
      present_op[0]       = CORE_EVICT_CLEAN;
      present_txn[0]      = '0;
      present_addr[0]     = line;
      core_state[0][line] = CORE_I;
      req.wake[0] <= 1'b1;
      single_request(0, CORE_RD_SHARED, line, 1'b0);
    end
  end

  // Without the engine, cores 0 and 1 share lines and wait on it, while
  // the other cores keep lines of their own and must still finish
  $display("[%0d] engine stopped", cycle);
  begin
    int fills_before;
    int private_fills;
    int private_before;
    private_before = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int l = 0; l < 4; l++) begin
        core_pool[c].push_back((c < 2) ? make_line(310, 'ha00 + l) : make_line(320 + c, 'ha00 + l));
      end
    end
    fills_before     = fills;
    engine_ready_pct = 0;
    max_outstanding  = 2;
    issuing          = '1;
    repeat (3000) @(posedge clk);
    private_fills = fills - fills_before;
    $display("  %0d fills while the engine was stopped", private_fills);
    require(private_fills > 100, "progress without the engine");
    engine_ready_pct = 80;
    drain(20000);
    for (int c = 0; c < NUM_CORES; c++) begin
      core_pool[c].delete();
    end
    max_outstanding = 8;
  end

  // A read of a line whose owner has not yet acknowledged its fill
  $display("[%0d] snoops behind unacknowledged fills", cycle);
  ack_delay_max = 30;
  grant_s_pct   = 0;
  for (int i = 0; i < 8; i++) begin
    line_addr_t line;
    int         first;
    int         second;
    line = make_line(303, 'h900 + i);
    single_request(0, CORE_RD_SHARED, line, 1'b0);
    single_request(0, CORE_EVICT_CLEAN, line, 1'b0);
    repeat (8) @(posedge clk);
    start_request(1 + i % 3, CORE_RD_SHARED, line, 1'b0, first);
    repeat (i) @(posedge clk);
    start_request(4 + i % 3, (i % 2 == 0) ? CORE_RD_SHARED : CORE_RD_UNIQUE, line, 1'b0, second);
    finish_request(1 + i % 3, first);
    finish_request(4 + i % 3, second);
  end
  drain(20000);
endtask

// ---------------------------------------------------------------------
// Error injection into the tag, directory and data arrays

int          peek_set;
logic [63:0] tag_words[      WAYS];
logic [63:0] dir_words[WAY_GROUPS];

for (genvar w = 0; w < WAYS; w++) begin : gen_tag_peek
  always @(negedge clk) begin
    tag_words[w] = 64'(u_bank.u_pipe.u_array.gen_way[w].u_tag.gen_array.mem[peek_set]);
  end
end

for (genvar g = 0; g < WAY_GROUPS; g++) begin : gen_dir_peek
  always @(negedge clk) begin
    dir_words[g] = 64'(u_bank.u_pipe.u_array.gen_group[g].u_dir.gen_array.mem[peek_set]);
  end
end

task automatic flip_tag(int set, int way, int bit_index);
  case (way)
    0: u_bank.u_pipe.u_array.gen_way[0].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    1: u_bank.u_pipe.u_array.gen_way[1].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    2: u_bank.u_pipe.u_array.gen_way[2].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    3: u_bank.u_pipe.u_array.gen_way[3].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    4: u_bank.u_pipe.u_array.gen_way[4].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    5: u_bank.u_pipe.u_array.gen_way[5].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    6: u_bank.u_pipe.u_array.gen_way[6].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    7: u_bank.u_pipe.u_array.gen_way[7].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    8: u_bank.u_pipe.u_array.gen_way[8].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    9: u_bank.u_pipe.u_array.gen_way[9].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    10: u_bank.u_pipe.u_array.gen_way[10].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    11: u_bank.u_pipe.u_array.gen_way[11].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    12: u_bank.u_pipe.u_array.gen_way[12].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    13: u_bank.u_pipe.u_array.gen_way[13].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    14: u_bank.u_pipe.u_array.gen_way[14].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
    default: u_bank.u_pipe.u_array.gen_way[15].u_tag.gen_array.mem[set][bit_index] ^= 1'b1;
  endcase
endtask

task automatic flip_dir(int set, int way, int bit_index);
  int index;
  index = (way % WAY_GROUP_WAYS) * DIR_WORD_BITS + bit_index;
  case (way / WAY_GROUP_WAYS)
    0: u_bank.u_pipe.u_array.gen_group[0].u_dir.gen_array.mem[set][index] ^= 1'b1;
    1: u_bank.u_pipe.u_array.gen_group[1].u_dir.gen_array.mem[set][index] ^= 1'b1;
    2: u_bank.u_pipe.u_array.gen_group[2].u_dir.gen_array.mem[set][index] ^= 1'b1;
    default: u_bank.u_pipe.u_array.gen_group[3].u_dir.gen_array.mem[set][index] ^= 1'b1;
  endcase
endtask

task automatic flip_data(int set, int way, int bit_index);
  int row;
  row = set * WAY_GROUP_WAYS + (way % WAY_GROUP_WAYS);
  case (way / WAY_GROUP_WAYS)
    0: u_bank.u_data.gen_group[0].u_ram.gen_array.mem[row][bit_index] ^= 1'b1;
    1: u_bank.u_data.gen_group[1].u_ram.gen_array.mem[row][bit_index] ^= 1'b1;
    2: u_bank.u_data.gen_group[2].u_ram.gen_array.mem[row][bit_index] ^= 1'b1;
    default: u_bank.u_data.gen_group[3].u_ram.gen_array.mem[row][bit_index] ^= 1'b1;
  endcase
endtask

// Way that holds a line, from the tag words
task automatic find_way(line_addr_t line, output int way);
  peek_set = set_of_line(line);
  @(negedge clk);
  @(negedge clk);
  way = -1;
  for (int w = 0; w < WAYS; w++) begin
    if (tag_words[w][TAG_BITS] && (tag_words[w][TAG_BITS-1:0] == line[LINE_ADDR_BITS-1-:TAG_BITS])) begin
      way = w;
    end
  end
  if (way < 0) begin
    fail($sformatf("line %h not found in the tag array", line));
  end
endtask

// A report leaves the bank two cycles after the error, which can be after the fill that found it
localparam int REPORT_WAIT_CYCLES = 4;

task automatic expect_report(err_kind_e kind, line_addr_t line, int earlier);
  int seen;
  seen = err_seen.exists(kind) ? err_seen[kind] : 0;
  for (int c = 0; c < REPORT_WAIT_CYCLES && seen <= earlier; c++) begin
    @(negedge clk);
    seen = err_seen.exists(kind) ? err_seen[kind] : 0;
  end
  if (seen <= earlier) begin
    fail($sformatf("no %s report for %h", kind.name(), line));
  end
endtask

function automatic int seen_count(err_kind_e kind);
  return err_seen.exists(kind) ? err_seen[kind] : 0;
endfunction

task automatic test_ecc();
  line_addr_t        line_a;
  line_addr_t        line_b;
  line_addr_t        line_c;
  int                way;
  int                earlier;
  int                writebacks_before;
  int                disabled_way;
  logic       [63:0] bad_word;

  grant_s_pct   = 100;
  rsp_ready_pct = 100;
  foreach (expect_err[k]) begin
    expect_err.delete(k);
  end
  expect_err[ERR_TAG_CE] = 1'b1;
  expect_err[ERR_TAG_UE] = 1'b1;
  expect_err[ERR_DIR_CE] = 1'b1;
  expect_err[ERR_DIR_UE] = 1'b1;
  expect_err[ERR_DATA_CE] = 1'b1;
  expect_err[ERR_DATA_UE] = 1'b1;

  line_a = make_line(50, 'h300);
  line_b = make_line(51, 'h301);
  line_c = make_line(52, 'h302);

  // Tag single-bit error: corrected, reported, written back
  single_request(0, CORE_RD_SHARED, line_a, 1'b0);
  find_way(line_a, way);
  $display("[%0d] tag single-bit error in way %0d", cycle, way);
  earlier = seen_count(ERR_TAG_CE);
  flip_tag(set_of_line(line_a), way, 0);
  single_request(1, CORE_RD_SHARED, line_a, 1'b0);
  expect_report(ERR_TAG_CE, line_a, earlier);
  find_way(line_a, way);
  if (way < 0) begin
    fail("tag not written back after a corrected error");
  end

  // Directory single-bit error
  $display("[%0d] directory single-bit error", cycle);
  earlier = seen_count(ERR_DIR_CE);
  flip_dir(set_of_line(line_a), way, 3);
  single_request(2, CORE_RD_SHARED, line_a, 1'b0);
  expect_report(ERR_DIR_CE, line_a, earlier);
  begin
    dir_t word;
    peek_set = set_of_line(line_a);
    @(negedge clk);
    @(negedge clk);
    word = dir_t'(dir_words[way/WAY_GROUP_WAYS][(way%WAY_GROUP_WAYS)*DIR_WORD_BITS+:DIR_BITS]);
    if (word.cores != 8'b0000_0111) begin
      fail($sformatf("directory word not corrected, cores %b", word.cores));
    end
  end

  // Data errors: one corrected, one poisoned
  $display("[%0d] data single-bit error", cycle);
  earlier = seen_count(ERR_DATA_CE);
  flip_data(set_of_line(line_a), way, 5);
  single_request(3, CORE_RD_SHARED, line_a, 1'b0);
  expect_report(ERR_DATA_CE, line_a, earlier);

  $display("[%0d] data double-bit error", cycle);
  earlier = seen_count(ERR_DATA_UE);
  flip_data(set_of_line(line_a), way, 100);
  flip_data(set_of_line(line_a), way, 101);
  lost_lines[line_a] = 1'b1;
  single_request(4, CORE_RD_SHARED, line_a, 1'b0);
  expect_report(ERR_DATA_UE, line_a, earlier);

  // Directory double-bit error: collect the cores, write back, refetch
  $display("[%0d] directory double-bit error", cycle);
  single_request(0, CORE_RD_SHARED, line_b, 1'b0);
  single_request(1, CORE_RD_SHARED, line_b, 1'b0);
  find_way(line_b, way);
  earlier = seen_count(ERR_DIR_UE);
  writebacks_before = writebacks;
  flip_dir(set_of_line(line_b), way, 0);
  flip_dir(set_of_line(line_b), way, 1);
  single_request(2, CORE_RD_SHARED, line_b, 1'b0);
  expect_report(ERR_DIR_UE, line_b, earlier);
  if (writebacks != writebacks_before + 1) begin
    fail("line with a directory error not written back");
  end
  if ((state_of(0, line_b) != CORE_I) || (state_of(1, line_b) != CORE_I)) begin
    fail("cores kept a line with a directory error");
  end

  // Tag double-bit error: the way leaves service until reset
  $display("[%0d] tag double-bit error", cycle);
  single_request(0, CORE_RD_SHARED, line_c, 1'b0);
  single_request(0, CORE_EVICT_CLEAN, line_c, 1'b0);
  repeat (10) @(posedge clk);
  find_way(line_c, disabled_way);
  earlier = seen_count(ERR_TAG_UE);
  flip_tag(set_of_line(line_c), disabled_way, 0);
  flip_tag(set_of_line(line_c), disabled_way, 1);
  peek_set = set_of_line(line_c);
  @(negedge clk);
  @(negedge clk);
  bad_word = tag_words[disabled_way];
  node_state.delete(line_c);
  single_request(1, CORE_RD_SHARED, line_c, 1'b0);
  expect_report(ERR_TAG_UE, line_c, earlier);

  // Fill the set past its ways; the disabled way must stay untouched
  for (int i = 0; i < 20; i++) begin
    line_addr_t line;
    line = make_line(52, 'h400 + i);
    single_request(i % NUM_CORES, CORE_RD_SHARED, line, 1'b0);
    single_request(i % NUM_CORES, CORE_EVICT_CLEAN, line, 1'b0);
  end
  drain(5000);
  peek_set = set_of_line(line_c);
  @(negedge clk);
  @(negedge clk);
  if (tag_words[disabled_way] != bad_word) begin
    fail("disabled way was written");
  end
  if (lines_in_set(52) > WAYS - 1) begin
    fail("set uses its disabled way");
  end
endtask

// ---------------------------------------------------------------------
// Replacement over the enabled ways

task automatic access_line(int c, line_addr_t line);
  single_request(c, CORE_RD_SHARED, line, 1'b0);
  single_request(c, CORE_EVICT_CLEAN, line, 1'b0);
  repeat (6) @(posedge clk);
endtask

task automatic test_lru();
  int misses;
  int evicted;

  check_mru = 1'b1;
  // A set filled to its ways keeps every line
  $display("[%0d] sixteen lines in one set", cycle);
  for (int i = 0; i < WAYS; i++) begin
    access_line(0, make_line(60, 'h500 + i));
  end
  misses = home_requests;
  for (int i = 0; i < WAYS; i++) begin
    access_line(1, make_line(60, 'h500 + i));
  end
  if ((home_requests != misses) || (evictions != 0)) begin
    fail("a full set lost a line without a miss");
  end

  // Past the ways, a victim is never the most recently used line
  $display("[%0d] twenty-four lines in one set", cycle);
  for (int i = 0; i < 200; i++) begin
    access_line(i % NUM_CORES, make_line(61, 'h600 + int'($urandom % 24)));
  end
  if (lines_in_set(61) > WAYS) begin
    fail("set 61 holds more lines than ways");
  end
  require(evictions > 0, "eviction");

  // Only the enabled groups take new lines
  $display("[%0d] two way groups enabled", cycle);
  cfg.way_group_enable = 4'b0011;
  evicted = evictions;
  for (int i = 0; i < 8; i++) begin
    access_line(0, make_line(62, 'h700 + i));
  end
  if (evictions != evicted) begin
    fail("eviction in a set with free enabled ways");
  end
  for (int i = 0; i < 60; i++) begin
    access_line(i % NUM_CORES, make_line(62, 'h700 + int'($urandom % 12)));
  end
  if (lines_in_set(62) > 8) begin
    fail($sformatf("set 62 holds %0d lines in eight enabled ways", lines_in_set(62)));
  end
  require(evictions > evicted, "eviction with two groups");
  drain(5000);
  cfg.way_group_enable = '1;
endtask

// ---------------------------------------------------------------------
// Clock gate

task automatic test_gate();
  line_addr_t line;
  int         open_latency;
  int         closed_latency;
  longint     idle_start;
  int         gated;

  grant_s_pct = 100;
  rsp_ready_pct = 100;
  line = make_line(70, 'h800);
  single_request(0, CORE_RD_SHARED, line, 1'b0);

  // Hit while the gate is still open
  single_request(1, CORE_RD_SHARED, line, 1'b1);
  open_latency = latency_max;
  if (!gate_enable) begin
    fail("gate closed in the middle of traffic");
  end

  // Idle: the gate closes after the idle count
  idle_start = last_activity;
  while (gate_enable) begin
    @(posedge clk);
    if (cycle - idle_start > 100) begin
      fail("gate never closed");
      break;
    end
  end
  $display("  gate closed %0d cycles after the last transfer (idle count %0d)", cycle - idle_start,
           cfg.gate_idle);
  if (cycle - idle_start > int'(cfg.gate_idle) + 4) begin
    fail("gate closed late");
  end
  gated = 0;
  repeat (200) begin
    @(posedge clk);
    gated += !gate_enable;
  end
  $display("  gate closed for %0d of 200 idle cycles", gated);
  if (gated != 200) begin
    fail("gate opened while idle");
  end

  // Hit that wakes the bank
  latency_max = 0;
  single_request(2, CORE_RD_SHARED, line, 1'b1);
  closed_latency = latency_max;
  $display("  hit latency %0d cycles with the gate open, %0d after waking", open_latency,
           closed_latency);
  if (closed_latency > open_latency + 2) begin
    fail("waking added more than two cycles to a hit");
  end

  // A longer idle count
  cfg.gate_idle = 8'd20;
  repeat (30) @(posedge clk);
  single_request(3, CORE_RD_SHARED, line, 1'b0);
  idle_start = last_activity;
  while (gate_enable) begin
    @(posedge clk);
    if (cycle - idle_start > 100) begin
      fail("gate never closed with idle count 20");
      break;
    end
  end
  $display("  gate closed %0d cycles after the last transfer (idle count 20)", cycle - idle_start);
  if ((cycle - idle_start > 24) || (cycle - idle_start < 20)) begin
    fail("gate did not follow idle count 20");
  end
endtask

// ---------------------------------------------------------------------
// Trace of one line, chosen with +TRACE=<line address in hex>

line_addr_t trace_line;
bit         tracing;

initial begin
  tracing = $value$plusargs("TRACE=%h", trace_line);
end

always @(posedge clk) begin
  if (!rst && tracing) begin
    if (req.valid != '0) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (req.valid[c] && req.ready[c] && (req.addr[c] == trace_line)) begin
          $display("[%0d] trace: core %0d sends %s txn %0d", cycle, c, req.op[c].name(),
                   req.txn[c]);
        end
      end
    end
    if (rsp.valid && rsp.ready && out_valid[rsp.core][rsp.txn] &&
          (out_line[rsp.core][rsp.txn] == trace_line)) begin
      $display("[%0d] trace: core %0d receives %s %s", cycle, rsp.core, rsp.kind.name(),
               rsp.state.name());
    end
    if (u_bank.u_pipe.op_d.valid && (u_bank.u_pipe.op_d.addr == trace_line)) begin
      $display(
          "[%0d] trace: decide %s core %0d op %s hit %0d way %0d dir %p served %0d requeue %0d alloc %0d",
          cycle, u_bank.u_pipe.op_d.kind.name(), u_bank.u_pipe.op_d.req.core,
          u_bank.u_pipe.op_d.req.op.name(), u_bank.u_pipe.look_d.hit, u_bank.u_pipe.look_d.hit_way,
          u_bank.u_pipe.look_d.dir_words[u_bank.u_pipe.look_d.hit_way], u_bank.u_pipe.served,
          u_bank.u_pipe.requeue, u_bank.alloc_valid);
      if (u_bank.u_pipe.op_d.kind == PASS_INSTALL) begin
        $display("[%0d] trace: install way %0d dir %p", cycle, u_bank.u_pipe.op_d.way,
                 u_bank.install_dir[u_bank.u_pipe.op_d.tracker]);
      end
    end
    if (u_bank.u_pipe.op_d.valid && (u_bank.u_pipe.op_d.kind == PASS_LOOKUP) &&
          u_bank.u_pipe.decide_dir_write && (u_bank.u_pipe.look_d.hit_way < WAYS) &&
          (u_bank.u_pipe.op_d.addr != trace_line) && u_bank.u_pipe.look_d.hit &&
          (u_bank.u_pipe.look_d.victim_addr == trace_line)) begin
      $display("[%0d] trace: other line %h decided in the set", cycle, u_bank.u_pipe.op_d.addr);
    end
    if (engine.request_valid && engine.request_ready && (engine.request_addr == trace_line)) begin
      $display("[%0d] trace: engine %s cores %b tag %h", cycle, engine.request_op.name(),
               engine.request_cores, engine.request_tag);
    end
    if (home_req.valid && home_req.ready && (home_req.hdr.addr == trace_line)) begin
      $display("[%0d] trace: home request %s", cycle, home_req.hdr.msg_type.name());
    end
    if (home_rsp.valid && home_rsp.ready && (home_rsp.hdr.addr == trace_line)) begin
      $display("[%0d] trace: home answer %s %s", cycle, home_rsp.hdr.msg_type.name(),
               home_rsp.hdr.state.name());
    end
  end
end

// ---------------------------------------------------------------------
// Snoops from homes: the snoop slot, held snoops and the answers

task automatic test_snoops();
  snoop_answer_t answer;
  longint        first;
  longint        fill_seen;
  int            txn;
  int            answered;
  line_addr_t    line;

  // Misses flow at one snoop per cycle
  $display("[%0d] snoops to lines the node does not hold", cycle);
  for (int k = 0; k < 24; k++) begin
    send_snoop(make_line(300 + k, 'h200), k % 2 == 1, k);
  end
  first = cycle;
  answered = 0;
  for (int k = 0; k < 24; k++) begin
    wait_snoop_answer(make_line(300 + k, 'h200), 200, answer);
    if ((answer.hdr.state != STATE_I) || answer.hdr.has_data) begin
      fail($sformatf("miss snoop answered %s", answer.hdr.state.name()));
    end
    if (answer.hdr.home_txn != txn_t'(k)) begin
      fail("snoop answer lost its home transaction");
    end
    answered++;
  end
  $display("  %0d answers in %0d cycles", answered, cycle - first);
  if (cycle - first > 40) begin
    fail($sformatf("24 miss snoops took %0d cycles", cycle - first));
  end

  // Lines held by the node alone, then by a core
  $display("[%0d] snoops to held lines", cycle);
  grant_s_pct = 0;
  grant_m_pct = 50;
  for (int k = 0; k < 8; k++) begin
    line = make_line(320 + k, 'h210);
    single_request(k % NUM_CORES, CORE_RD_SHARED, line, 1'b0);
    single_request(k % NUM_CORES, CORE_EVICT_CLEAN, line, 1'b0);
  end
  repeat (20) @(posedge clk);
  for (int k = 0; k < 8; k++) begin
    line = make_line(320 + k, 'h210);
    send_snoop(line, 1'b0, k);
    wait_snoop_answer(line, 200, answer);
    if (answer.hdr.state != STATE_S) begin
      fail($sformatf("SnpShared of %h answered %s", line, answer.hdr.state.name()));
    end
    send_snoop(line, 1'b1, k);
    wait_snoop_answer(line, 200, answer);
    if (answer.hdr.state != STATE_I) begin
      fail($sformatf("SnpInv of %h answered %s", line, answer.hdr.state.name()));
    end
  end

  // The invalidated lines miss again, and a core copy is collected
  for (int k = 0; k < 4; k++) begin
    int requests_before;
    line   = make_line(320 + k, 'h210);
    requests_before = home_requests;
    single_request(1, CORE_RD_UNIQUE, line, 1'b0);
    if (home_requests == requests_before) begin
      fail($sformatf("line %h still hit after SnpInv", line));
    end
    core_data[1][line]  = golden_of(line) ^ line_data_t'(k + 1);
    golden[line]        = core_data[1][line];
    core_state[1][line] = CORE_M;
    send_snoop(line, k % 2 == 0, 40 + k);
    wait_snoop_answer(line, 400, answer);
    if (!answer.hdr.has_data) begin
      fail($sformatf("snoop of %h held dirty in a core answered without data", line));
    end
  end
  drain(5000);

  // A snoop reaching a request in flight waits for the fill and its acknowledgment
  $display("[%0d] snoop held by a tracker", cycle);
  home_delay_min = 120;
  home_delay_max = 120;
  ack_delay_max  = 20;
  line           = make_line(340, 'h220);
  start_request(2, CORE_RD_SHARED, line, 1'b0, txn);
  repeat (30) @(posedge clk);
  send_snoop(line, 1'b1, 50);
  fill_seen = 0;
  while (out_valid[2][txn]) begin
    @(posedge clk);
  end
  fill_seen = cycle;
  wait_snoop_answer(line, 1000, answer);
  if (answer.when < fill_seen) begin
    fail("held snoop answered before the fill");
  end
  if (answer.hdr.state != STATE_I) begin
    fail("held SnpInv not answered I");
  end
  drain(5000);

  // A second snoop of a held line and a message that is not a snoop are
  // protocol errors. The snoop checker flags both, so it is off meanwhile.
  $display("[%0d] protocol errors on the snoop input", cycle);
  expect_err[ERR_PROTOCOL] = 1'b1;
  err_seen[ERR_PROTOCOL]   = 0;
  $assertoff;
  line = make_line(342, 'h220);
  start_request(4, CORE_RD_SHARED, line, 1'b0, txn);
  repeat (30) @(posedge clk);
  send_snoop(line, 1'b0, 52);
  send_snoop(line, 1'b0, 53);
  begin
    msg_hdr_t stray;
    stray          = '0;
    stray.msg_type = MSG_DATA;
    stray.src_node = home_of(line);
    stray.dst_node = NODE;
    stray.addr     = make_line(343, 'h220);
    snoop_queue.push_back(stray);
  end
  while (out_valid[4][txn]) begin
    @(posedge clk);
  end
  fill_seen = cycle;
  for (int k = 0; k < 2; k++) begin
    wait_snoop_answer(line, 1000, answer);
    if ((answer.when < fill_seen) || (answer.hdr.state != STATE_S)) begin
      fail("snoop held with a second one answered wrongly");
    end
  end
  drain(5000);
  $asserton;
  if (err_seen[ERR_PROTOCOL] != 2) begin
    fail($sformatf("%0d protocol errors reported, expected 2", err_seen[ERR_PROTOCOL]));
  end
  expect_err.delete(ERR_PROTOCOL);

  // A Retry answers the held snoop at once, before the resend
  $display("[%0d] snoop answered on a Retry", cycle);
  retry_pct   = 100;
  max_retries = 1;
  line        = make_line(341, 'h220);
  start_request(3, CORE_RD_SHARED, line, 1'b0, txn);
  repeat (30) @(posedge clk);
  send_snoop(line, 1'b0, 51);
  wait_snoop_answer(line, 1000, answer);
  if (out_valid[3][txn] == 1'b0) begin
    fail("snoop held past the Retry until the fill");
  end
  if ((answer.hdr.state != STATE_I) || (answer.when - first < 120)) begin
    fail("snoop on a Retry answered wrongly");
  end
  retry_pct      = 0;
  home_delay_min = 4;
  home_delay_max = 30;
  drain(5000);

  // Random core traffic with snoops to the same lines
  $display("[%0d] snoops among random traffic", cycle);
  make_pool(360, 2, 20);
  issuing = '1;
  for (int k = 0; k < 200; k++) begin
    repeat (between(1, 20)) @(posedge clk);
    line = pool[between(0, pool.size() - 1)];
    if (!snoop_line_out.exists(line)) begin
      send_snoop(line, chance(50), k);
    end
    while (snoops_out > 6) begin
      @(posedge clk);
    end
  end
  drain(20000);
  snoop_answers.delete();
  report_counts();
endtask

// ---------------------------------------------------------------------
// Resends after a Retry wait for the answers of snoops taken from the tracker

typedef struct {
  line_addr_t addr;
  msg_type_e  msg_type;
  longint     when;
} request_seen_t;

request_seen_t requests_seen[$];
bit            log_requests;

always @(posedge clk) begin
  if (!rst && log_requests && home_req.valid && home_req.ready) begin
    requests_seen.push_back('{addr: home_req.hdr.addr, msg_type: home_req.hdr.msg_type, when: cycle});
  end
end

// Keep the bank's answer output stopped until the answer for a line has waited there.
// The held snoops wait 300 cycles, longer than an 8-bit backoff count can delay a resend.
task automatic hold_snoop_answer(line_addr_t line, int cycles);
  longint start;
  start = cycle;
  while (!(snoop_rsp.valid && (snoop_rsp.hdr.addr == line))) begin
    if (cycle - start > 2000) begin
      fail($sformatf("no snoop answer for %h at the bank output", line));
      break;
    end
    @(posedge clk);
  end
  repeat (cycles) @(posedge clk);
  snoop_rsp_hold = 1'b0;
endtask

// The line's second request is the resend, and it must leave after the snoop answer
task automatic check_resend(line_addr_t line, longint answer_when, msg_type_e first_type,
                            msg_type_e resend_type);
  request_seen_t seen[$];
  foreach (requests_seen[i]) begin
    if (requests_seen[i].addr == line) begin
      seen.push_back(requests_seen[i]);
    end
  end
  if (seen.size() != 2) begin
    fail($sformatf("%0d requests for %h, expected the request and one resend", seen.size(), line));
    return;
  end
  $display("  %s at %0d, snoop answer at %0d, resend %s at %0d", seen[0].msg_type.name(),
           seen[0].when, answer_when, seen[1].msg_type.name(), seen[1].when);
  if (seen[0].msg_type != first_type) begin
    fail($sformatf("request for %h sent as %s", line, seen[0].msg_type.name()));
  end
  if (seen[1].msg_type != resend_type) begin
    fail($sformatf("resend for %h sent as %s, expected %s", line, seen[1].msg_type.name(),
                   resend_type.name()));
  end
  if (seen[1].when <= answer_when) begin
    fail($sformatf("resend for %h left at %0d, before the snoop answer at %0d", line, seen[1].when,
                   answer_when));
  end
endtask

task automatic test_snoop_resend();
  snoop_answer_t answer;
  int            txn;
  int            retries_before;
  line_addr_t    line;

  log_requests   = 1'b1;
  retry_pct      = 100;
  max_retries    = 1;
  home_delay_min = 60;
  home_delay_max = 60;
  cfg.retry_backoff = 8'd2;

  // Held snoop answered from the array after the Retry
  $display("[%0d] held SnpShared answered on a Retry", cycle);
  line = make_line(380, 'h230);
  start_request(3, CORE_RD_SHARED, line, 1'b0, txn);
  repeat (20) @(posedge clk);
  snoop_rsp_hold = 1'b1;
  send_snoop(line, 1'b0, 60);
  hold_snoop_answer(line, 300);
  wait_snoop_answer(line, 1000, answer);
  finish_request(3, txn);
  if (answer.hdr.state != STATE_I) begin
    fail($sformatf("SnpShared of a line in flight answered %s", answer.hdr.state.name()));
  end
  check_resend(line, answer.when, MSG_RD_SHARED, MSG_RD_SHARED);
  drain(5000);

  // Bring a line into core 2 in S, with no request logged
  line        = make_line(381, 'h230);
  retry_pct   = 0;
  grant_s_pct = 100;
  single_request(2, CORE_RD_SHARED, line, 1'b0);
  drain(5000);
  requests_seen.delete();

  // Held SnpInv that snoops core 2 slowly while its Upgrade backs off
  $display("[%0d] held SnpInv with a core snoop, Upgrade retried", cycle);
  retry_pct        = 100;
  engine_delay_min = 40;
  engine_delay_max = 40;
  start_request(2, CORE_UPGRADE, line, 1'b0, txn);
  repeat (20) @(posedge clk);
  snoop_rsp_hold = 1'b1;
  send_snoop(line, 1'b1, 61);
  hold_snoop_answer(line, 300);
  wait_snoop_answer(line, 1000, answer);
  finish_request(2, txn);
  if (answer.hdr.state != STATE_I) begin
    fail($sformatf("SnpInv of a line in S answered %s", answer.hdr.state.name()));
  end
  check_resend(line, answer.when, MSG_UPGRADE, MSG_RD_UNIQUE);
  drain(5000);

  // Snoop that arrives while the request backs off
  $display("[%0d] SnpShared meeting a request in Backoff", cycle);
  engine_delay_min  = 1;
  engine_delay_max  = 12;
  home_delay_min    = 30;
  home_delay_max    = 30;
  cfg.retry_backoff = 8'd60;
  line              = make_line(382, 'h230);
  retries_before    = retries_sent;
  start_request(4, CORE_RD_SHARED, line, 1'b0, txn);
  while (retries_sent == retries_before) begin
    @(posedge clk);
  end
  repeat (4) @(posedge clk);
  snoop_rsp_hold = 1'b1;
  send_snoop(line, 1'b0, 62);
  hold_snoop_answer(line, 100);
  wait_snoop_answer(line, 1000, answer);
  finish_request(4, txn);
  check_resend(line, answer.when, MSG_RD_SHARED, MSG_RD_SHARED);
  drain(5000);

  log_requests = 1'b0;
  snoop_answers.delete();
  report_counts();
endtask

// ---------------------------------------------------------------------
// Snoop held in the cycle of its tracker's Retry

task automatic test_snoop_release();
  snoop_answer_t answer;
  int            txn;
  line_addr_t    line;

  retry_pct         = 100;
  max_retries       = 1;
  home_delay_min    = 60;
  home_delay_max    = 60;
  cfg.retry_backoff = 8'd2;

  // Sweep the snoop across the Retry, one line per offset
  $display("[%0d] SnpShared sent 40 to 100 cycles after a RdShared that is retried", cycle);
  for (int offset = 40; offset <= 100; offset++) begin
    line = make_line(400 + offset, 'h231);
    start_request(3, CORE_RD_SHARED, line, 1'b0, txn);
    repeat (offset) @(posedge clk);
    send_snoop(line, 1'b0, offset);
    wait_snoop_answer(line, 2000, answer);

    // Stop at a lost answer, because its tracker then waits for the SnpRsp forever
    if (errors != 0) begin
      break;
    end
    finish_request(3, txn);
    drain(5000);
  end

  // Check that one lookup met the release
  $display("  %0d snoops held in the cycle of their tracker's release", held_on_release);
  require(held_on_release > 0, "a snoop held in the cycle of its tracker's release");
  snoop_answers.delete();
  report_counts();
endtask

// ---------------------------------------------------------------------
// Writeback buffer full: no WB leaves, yet every home answer is taken

task automatic test_wb_full();
  int waiting_max;
  int queue_max;
  int full_cycles;

  unique_pct     = 60;
  upgrade_pct    = 20;
  grant_m_pct    = 60;
  write_pct      = 30;
  writeback_pct  = 20;
  rsp_ready_pct  = 100;
  home_ready_pct = 100;
  count_events   = 1'b1;
  make_pool(300, 2, 40);

  // Warm the sets with dirty lines
  $display("[%0d] filling two sets with dirty lines", cycle);
  run_traffic(6000);
  report_counts();

  // Leave this bank two entries and send no WB, as when every other bank
  // fills the buffer and the remote homes take nothing
  $display("[%0d] writeback buffer held full, answers must still be taken", cycle);
  wb_capacity     = 2;
  wb_stall        = 1'b1;
  home_hold_limit = 200;
  waiting_max     = 0;
  queue_max       = 0;
  full_cycles     = 0;
  issuing         = '1;
  issue_pct       = 60;
  repeat (6000) begin
    int waiting;
    @(posedge clk);
    waiting = 0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      waiting += (u_bank.trackers[t].busy && u_bank.trackers[t].wb_wait) ? 1 : 0;
    end
    waiting_max = (waiting > waiting_max) ? waiting : waiting_max;
    queue_max   = ($countones(u_bank.queue_valid) > queue_max) ? $countones(u_bank.queue_valid) :
        queue_max;
    full_cycles += (($countones(wb_valid) + wb_reserved) >= wb_capacity) ? 1 : 0;
  end
  issuing = '0;
  $display("  trackers waiting for an entry: up to %0d, conflict queue up to %0d of %0d", waiting_max,
           queue_max, CQ_ENTRIES);
  $display("  buffer full for %0d cycles, longest answer wait %0d cycles", full_cycles,
           home_wait_max);
  $display("  reservation requests refused: %0d", wb_refused);

  // Let the WBs go and finish everything
  $display("[%0d] writeback buffer released", cycle);
  home_hold_limit = 0;
  wb_stall        = 1'b0;
  wb_capacity     = WB_ENTRIES;
  drain(20000);
  report_counts();
  require(waiting_max > 0, "miss waiting for a writeback buffer entry");
  require(full_cycles > 1000, "writeback buffer held full");
  require(queue_max == CQ_ENTRIES, "full conflict queue");
  require(wb_refused > 0, "refused writeback buffer reservation");
endtask
