// Coherence engine unit testbench

module tb_engine
  import sp_pkg::*;
  import engine_tb_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int ENTRIES = BANKS * ENTRIES_PER_BANK;

  // Documented latencies with no other traffic
  localparam int FIRST_SNOOP_LATENCY = 2;
  localparam int DONE_LATENCY = 2;
  localparam int EMPTY_DONE_LATENCY = 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic test_enable = 1'b0;
  logic gate_enable;

  always #5 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
  end

  sp_engine_if bank_engine[BANKS] ();
  sp_core_snoop_if snoop ();

  sp_coherence_engine #(
      .SIZE(SIZE)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .test_enable(test_enable),
      .entry_idle ('0),
      .bank_engine(bank_engine),
      .snoop      (snoop),
      .gate_enable(gate_enable)
  );

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    engine_bank_model #(
        .BANK(b),
        .SIZE(SIZE)
    ) u_bank (
        .clk   (clk),
        .rst   (rst),
        .engine(bank_engine[b])
    );
  end

  // Core port models, one per core
  logic         [NUM_CORES-1:0] snoop_ready;
  logic         [NUM_CORES-1:0] response_valid;
  core_snp_id_t [NUM_CORES-1:0] response_id;
  state_e       [NUM_CORES-1:0] response_state;
  logic         [NUM_CORES-1:0] response_has_data;
  line_data_t   [NUM_CORES-1:0] response_data;
  poison_t      [NUM_CORES-1:0] response_poison;

  assign snoop.snoop_ready       = snoop_ready;
  assign snoop.response_valid    = response_valid;
  assign snoop.response_id       = response_id;
  assign snoop.response_state    = response_state;
  assign snoop.response_has_data = response_has_data;
  assign snoop.response_data     = response_data;
  assign snoop.response_poison   = response_poison;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    engine_core_model #(
        .CORE(c)
    ) u_core (
        .clk              (clk),
        .rst              (rst),
        .snoop_valid      (snoop.snoop_valid[c]),
        .snoop_ready      (snoop_ready[c]),
        .snoop_op         (snoop.snoop_op[c]),
        .snoop_addr       (snoop.snoop_addr[c]),
        .snoop_id         (snoop.snoop_id[c]),
        .response_valid   (response_valid[c]),
        .response_ready   (snoop.response_ready[c]),
        .response_id      (response_id[c]),
        .response_state   (response_state[c]),
        .response_has_data(response_has_data[c]),
        .response_data    (response_data[c]),
        .response_poison  (response_poison[c])
    );
  end

  // Reset clears what is in flight, and marks the first cycle after it
  logic   rst_seen;
  longint first_cycle_after_reset;

  always @(posedge clk) begin
    if (rst) begin
      clear_flight();
    end else if (rst_seen) begin
      first_cycle_after_reset = cycle;
    end
    rst_seen <= rst;
  end

  // Gating and snoop rate
  longint gate_cycles;
  longint entry_clocks;
  longint run_cycles;
  int     peak_snoops;

  always @(posedge clk) begin
    if (!rst) begin
      int sent;
      sent = $countones(snoop.snoop_valid & snoop_ready);
      peak_snoops = (sent > peak_snoops) ? sent : peak_snoops;
      gate_cycles += longint'(gate_enable);
      entry_clocks += longint'($countones(dut.entry_gate));
      run_cycles++;
    end
  end

  // Steps
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(int limit, string step);
    int waited;
    waited = 0;
    while (!banks_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!banks_idle()) begin
      fail($sformatf("%s: %0d requests still in the table after %0d cycles", step, in_table, limit
           ));
    end
  endtask

  task automatic reset_engine(int length);
    @(negedge clk);
    rst = 1'b1;
    wait_cycles(length);
  endtask

  function automatic void all_invalid(line_addr_t addr);
    state_e states[NUM_CORES];
    for (int c = 0; c < NUM_CORES; c++) begin
      states[c] = STATE_I;
    end
    set_line(addr, states, '0);
  endfunction

  function automatic void one_state(line_addr_t addr, int core, state_e state);
    state_e states[NUM_CORES];
    for (int c = 0; c < NUM_CORES; c++) begin
      states[c] = STATE_I;
    end
    states[core] = state;
    set_line(addr, states, random_line());
  endfunction

  function automatic void clear_history();
    for (int c = 0; c < NUM_CORES; c++) begin
      snoop_history[c].delete();
    end
  endfunction

  // Answers held back until both snoops have reached their cores
  task automatic release_together(int snoops_before, int expected);
    int waited;
    waited = 0;
    while (snoops_sent < snoops_before + expected && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (snoops_sent < snoops_before + expected) begin
      fail("held snoops never reached their cores");
    end
    wait_cycles(3);
    answer_hold = 1'b0;
  endtask

  // Directed cases
  task automatic run_basic();
    line_addr_t addr;
    line_addr_t other;
    state_e     states       [NUM_CORES];
    int         snoops_start;
    int         last_bank;

    last_bank = BANKS - 1;
    ready_percent = 100;
    delay_min = 0;
    delay_max = 0;

    $display("[%0d] empty core set", cycle);
    addr = bank_line(0, 0, BANKS);
    all_invalid(addr);
    push_request(0, 0, CORE_SNP_SHARED, addr, '0);
    wait_idle(50, "empty core set");
    if (done_cycle[0][0] - accept_cycle_of[0][0] != EMPTY_DONE_LATENCY) begin
      fail($sformatf(
           "empty request done %0d cycles after acceptance, expected %0d",
           done_cycle[0][0] - accept_cycle_of[0][0],
           EMPTY_DONE_LATENCY
           ));
    end

    $display("[%0d] one core, unloaded latency", cycle);
    addr = bank_line(0, 1, BANKS);
    one_state(addr, 3, STATE_S);
    push_request(0, 1, CORE_SNP_SHARED, addr, 8'b0000_1000);
    wait_idle(50, "one core");
    $display("[%0d] request to first snoop %0d cycles, last answer to done %0d cycles", cycle,
             last_first_snoop, last_done_latency);
    if (last_first_snoop != FIRST_SNOOP_LATENCY || last_done_latency != DONE_LATENCY) begin
      fail($sformatf(
           "unloaded latencies %0d and %0d, expected %0d and %0d",
           last_first_snoop,
           last_done_latency,
           FIRST_SNOOP_LATENCY,
           DONE_LATENCY
           ));
    end

    $display("[%0d] SnpInv to every core, one in M", cycle);
    clear_history();
    addr = bank_line(0, 2, BANKS);
    one_state(addr, 5, STATE_M);
    push_request(0, 2, CORE_SNP_INV, addr, '1);
    wait_idle(50, "SnpInv to every core");
    for (int c = 1; c < NUM_CORES; c++) begin
      if (snoop_history[c].size() != 1 || snoop_history[c][0] != snoop_history[0][0]) begin
        fail("snoops of one request to eight cores did not leave in one cycle");
      end
    end

    $display("[%0d] SnpShared to random sets and spreads", cycle);
    for (int i = 0; i < 40; i++) begin
      addr = bank_line(i % BANKS, 3 + i / BANKS, BANKS);
      scatter_line(addr);
      push_request(i % BANKS, 3, (i % 3 == 0) ? CORE_SNP_INV : CORE_SNP_SHARED, addr,
                   core_mask_t'($urandom_range((1 << NUM_CORES) - 1)));
      wait_idle(50, "random sets");
    end

    $display("[%0d] every bank at once, every core named", cycle);
    clear_history();
    for (int b = 0; b < BANKS; b++) begin
      addr = bank_line(b, 10, BANKS);
      scatter_line(addr);
      push_request(b, 4, CORE_SNP_SHARED, addr, '1);
    end
    wait_idle(100, "every bank at once");
    for (int b = 1; b < BANKS; b++) begin
      if (accept_cycle_of[b][4] != accept_cycle_of[0][4]) begin
        fail("requests of different banks were not accepted in one cycle");
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snoop_history[c].size() != BANKS ||
          snoop_history[c][BANKS-1] - snoop_history[c][0] != BANKS - 1) begin
        fail($sformatf("core %0d did not take one snoop per cycle", c));
      end
      if (snoop_history[c][0] != snoop_history[0][0]) begin
        fail("cores were not snooped in parallel");
      end
    end

    $display("[%0d] second request for a line waits for the first", cycle);
    delay_min = 30;
    delay_max = 30;
    addr = bank_line(0, 11, BANKS);
    one_state(addr, 1, STATE_M);
    push_request(0, 5, CORE_SNP_SHARED, addr, 8'b0000_0010);
    push_request(0, 6, CORE_SNP_INV, addr, 8'b0000_0110);
    wait_idle(200, "same line");
    if (accept_cycle_of[0][6] <= done_cycle[0][5]) begin
      fail("second request for a line accepted before the first was done");
    end

    $display("[%0d] full bank stops taking requests", cycle);
    for (int i = 0; i < ENTRIES_PER_BANK + 1; i++) begin
      addr = bank_line(last_bank, 12 + i, BANKS);
      one_state(addr, 0, STATE_E);
      push_request(last_bank, 7 + i, CORE_SNP_INV, addr, 8'b0000_0001);
    end
    wait_idle(300, "full bank");
    if (accept_cycle_of[last_bank][7+ENTRIES_PER_BANK] <= done_cycle[last_bank][7] &&
        accept_cycle_of[last_bank][7+ENTRIES_PER_BANK] <= done_cycle[last_bank][8]) begin
      fail("request accepted into a full bank");
    end
    delay_min = 0;
    delay_max = 0;

    $display("[%0d] two entries of one bank finish together", cycle);
    answer_hold = 1'b1;
    snoops_start = snoops_sent;
    addr = bank_line(0, 15, BANKS);
    other = bank_line(0, 16, BANKS);
    one_state(addr, 1, STATE_S);
    one_state(other, 2, STATE_S);
    push_request(0, 0, CORE_SNP_SHARED, addr, 8'b0000_0010);
    push_request(0, 1, CORE_SNP_SHARED, other, 8'b0000_0100);
    release_together(snoops_start, 2);
    wait_idle(50, "finish together");
    if (done_cycle[0][0] - done_cycle[0][1] != 1 && done_cycle[0][1] - done_cycle[0][0] != 1) begin
      fail("dones of one bank finishing together were not sent on consecutive cycles");
    end

    $display("[%0d] two dirty answers at once", cycle);
    answer_hold = 1'b1;
    snoops_start = snoops_sent;
    addr = bank_line(0, 17, BANKS);
    other = bank_line(0, 18, BANKS);
    one_state(addr, 1, STATE_M);
    one_state(other, 2, STATE_M);
    push_request(0, 2, CORE_SNP_INV, addr, 8'b0000_0010);
    push_request(0, 3, CORE_SNP_SHARED, other, 8'b0000_0100);
    release_together(snoops_start, 2);
    wait_idle(50, "dirty answers");
    if (answer_cycle[1] - answer_cycle[2] != 1 && answer_cycle[2] - answer_cycle[1] != 1) begin
      fail("two dirty answers offered together were not taken on consecutive cycles");
    end

    $display("[%0d] request in the first cycle after reset", cycle);
    reset_engine(3);
    rst  = 1'b0;
    addr = bank_line(0, 19, BANKS);
    for (int c = 0; c < NUM_CORES; c++) begin
      states[c] = (c % 2 == 0) ? STATE_S : STATE_I;
    end
    set_line(addr, states, '0);
    push_request(0, 9, CORE_SNP_SHARED, addr, 8'b0101_0101);
    wait_idle(50, "first cycle after reset");
    if (accept_cycle_of[0][9] != first_cycle_after_reset) begin
      fail("request not accepted in the first cycle after reset");
    end
  endtask

  // Random traffic with three phases of snoop backpressure, then a reset under traffic
  task automatic run_random();
    int     start_snoops;
    longint start_cycle;
    int     waited;

    $display("[%0d] phase 1: random stalls", cycle);
    random_requests = 1'b1;
    request_percent = 10;
    ready_percent = 60;
    delay_min = 0;
    delay_max = 16;
    for (int i = 0; i < 4; i++) begin
      wait_cycles(1000);
      $display("[%0d] %0d done, %0d dirty, %0d in the table", cycle, dones, dirty_dones, in_table);
    end

    $display("[%0d] phase 2: no snoop taken until the table is full", cycle);
    ready_percent = 0;
    cores_required = 1'b1;
    request_percent = 100;
    waited = 0;
    while (in_table != ENTRIES && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (in_table != ENTRIES) begin
      fail($sformatf("table never filled, %0d of %0d entries", in_table, ENTRIES));
    end
    $display("[%0d] table full with %0d entries", cycle, in_table);
    wait_cycles(50);

    $display("[%0d] phase 3: full rate", cycle);
    ready_percent = 100;
    cores_required = 1'b0;
    delay_min = 0;
    delay_max = 1;
    start_snoops = snoops_sent;
    start_cycle = cycle;
    for (int i = 0; i < 4; i++) begin
      wait_cycles(1000);
      $display("[%0d] %0d done, %0d dirty, %0d in the table", cycle, dones, dirty_dones, in_table);
    end
    $display("[%0d] full rate: %0.2f snoops per cycle, peak %0d in one cycle", cycle,
             real'(snoops_sent - start_snoops) / real'(cycle - start_cycle), peak_snoops);

    random_requests = 1'b0;
    wait_idle(2000, "drain");

    $display("[%0d] reset under traffic", cycle);
    random_requests = 1'b1;
    request_percent = 30;
    ready_percent = 70;
    delay_max = 12;
    wait_cycles(600);
    random_requests = 1'b0;
    reset_engine(4);
    rst = 1'b0;
    push_request(0, 0, CORE_SNP_INV, bank_line(0, 0, BANKS), '1);
    wait_cycles(2);
    if (accept_cycle_of[0][0] != first_cycle_after_reset) begin
      fail("request not accepted in the first cycle after reset");
    end
    random_requests = 1'b1;
    wait_cycles(1000);
    random_requests = 1'b0;
    wait_idle(2000, "drain after reset");
  endtask

  // Dirty answers that wait in the table, with every clock gate held open
  task automatic run_test_enable();
    line_addr_t addr;
    state_e     states[NUM_CORES];

    ready_percent = 100;
    delay_min = 0;
    delay_max = 0;
    slow_delay = 17;

    $display("[%0d] dirty answer 17 cycles ahead of the last answer", cycle);
    for (int i = 0; i < 8; i++) begin
      addr = bank_line(i % BANKS, 20 + i, BANKS);
      for (int c = 0; c < NUM_CORES; c++) begin
        states[c] = STATE_I;
      end
      states[1] = STATE_M;
      states[2] = STATE_S;
      set_line(addr, states, random_line());
      lines[addr].poison = poison_t'(i % 4);
      slow_core = (i % 2 == 0) ? 2 : 1;
      push_request(i % BANKS, i, (i % 4 < 2) ? CORE_SNP_SHARED : CORE_SNP_INV, addr, 8'b0000_0110);
      wait_idle(100, "dirty answer ahead of the last answer");
    end
    slow_core = -1;

    $display("[%0d] dirty answers held while the other entry of the bank finishes", cycle);
    delay_min = 0;
    delay_max = 20;
    for (int i = 0; i < 16; i++) begin
      addr = bank_line(0, 30 + i, BANKS);
      scatter_line(addr);
      push_request(0, i, (i % 2 == 0) ? CORE_SNP_SHARED : CORE_SNP_INV, addr,
                   core_mask_t'($urandom_range((1 << NUM_CORES) - 1)));
    end
    wait_idle(2000, "dirty answers held");
    $display("[%0d] %0d done, %0d dirty", cycle, dones, dirty_dones);

    run_random();
  endtask

  // Entry clocks stop once the table is empty
  task automatic check_gates_closed();
    wait_cycles(4);
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      if (gate_enable) begin
        fail("an entry clock runs with the table empty");
      end
    end
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "engine_basic";
    end
    $display("[0] %s: %0d banks, %0d table entries (%0d per bank)", test_name, BANKS, ENTRIES,
             ENTRIES_PER_BANK);

    // Hold every clock gate open from reset on
    test_enable = test_name == "engine_test_enable";
    if (test_enable) begin
      $display("[0] test_enable high");
    end

    rst = 1'b1;
    wait_cycles(4);
    rst = 1'b0;
    wait_cycles(2);

    if (test_name == "engine_basic") begin
      run_basic();
    end else if (test_name == "engine_test_enable") begin
      run_test_enable();
    end else if (test_name == "engine_random" || test_name == "engine_random_layout") begin
      run_random();
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end
    check_gates_closed();

    $display("[%0d] %0d accepted, %0d done (%0d dirty, %0d with sharers), %0d snoops, %0d answers",
             cycle, accepts, dones, dirty_dones, shared_dones, snoops_sent, answers_taken);
    $display("[%0d] %0d dirty dones carried poison", cycle, poison_dones);
    $display(
        "[%0d] request to first snoop %0d to %0d cycles, last answer to done %0d to %0d cycles",
        cycle, first_snoop_min, first_snoop_max, done_latency_min, done_latency_max);
    $display("[%0d] gate_enable high in %0.1f%% of cycles, each entry clocked in %0.1f%% of cycles",
             cycle, 100.0 * real'(gate_cycles) / real'(run_cycles),
             100.0 * real'(entry_clocks) / real'(run_cycles * ENTRIES));

    if (test_name != "engine_basic" && poison_dones == 0) begin
      fail("no dirty done carried poison");
    end
    if (test_name != "engine_basic" && (dones < 1000 || dirty_dones == 0 || shared_dones == 0)) begin
      fail($sformatf(
           "too little traffic: %0d done, %0d dirty, %0d shared", dones, dirty_dones, shared_dones
           ));
    end
    if (records.size() != 0) begin
      fail($sformatf("%0d requests never done", records.size()));
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #50_000_000;
    $display("FAIL engine: simulation time limit");
    $finish;
  end

endmodule
