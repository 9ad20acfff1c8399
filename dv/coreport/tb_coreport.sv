// Core port unit testbench

module tb_coreport
  import sp_pkg::*;
  import coreport_tb_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
);

  localparam int NUM_BANKS = cfg_banks(SIZE);
  localparam int REQ_CREDITS = 4;
  localparam int WDATA_CREDITS = 4;
  localparam int RSP_CREDITS = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_done = 1'b0;
  logic quiesce = 1'b0;
  logic quiesced;

  always #5 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
  end

  // Core signals
  logic             [NUM_CORES-1:0] core_req_valid;
  core_op_e         [NUM_CORES-1:0] core_req_op;
  core_txn_t        [NUM_CORES-1:0] core_req_txn;
  line_addr_t       [NUM_CORES-1:0] core_req_addr;
  logic             [NUM_CORES-1:0] core_req_credit;
  logic             [NUM_CORES-1:0] core_wdata_valid;
  core_wdata_kind_e [NUM_CORES-1:0] core_wdata_kind;
  core_txn_t        [NUM_CORES-1:0] core_wdata_txn;
  logic             [NUM_CORES-1:0] core_wdata_beat;
  beat_data_t       [NUM_CORES-1:0] core_wdata_data;
  logic             [NUM_CORES-1:0] core_wdata_poison;
  logic             [NUM_CORES-1:0] core_wdata_credit;
  logic             [NUM_CORES-1:0] core_rsp_valid;
  core_rsp_op_e     [NUM_CORES-1:0] core_rsp_op;
  core_txn_t        [NUM_CORES-1:0] core_rsp_txn;
  state_e           [NUM_CORES-1:0] core_rsp_state;
  logic             [NUM_CORES-1:0] core_rsp_has_data;
  logic             [NUM_CORES-1:0] core_rsp_credit;
  logic             [NUM_CORES-1:0] core_snp_valid;
  core_snp_op_e     [NUM_CORES-1:0] core_snp_op;
  core_snp_id_t     [NUM_CORES-1:0] core_snp_id;
  line_addr_t       [NUM_CORES-1:0] core_snp_addr;
  logic             [NUM_CORES-1:0] core_snp_credit;
  logic             [NUM_CORES-1:0] core_fill_valid;
  core_fill_kind_e  [NUM_CORES-1:0] core_fill_kind;
  core_txn_t        [NUM_CORES-1:0] core_fill_txn;
  logic             [NUM_CORES-1:0] core_fill_beat;
  state_e           [NUM_CORES-1:0] core_fill_state;
  logic             [NUM_CORES-1:0] core_fill_error;
  logic             [NUM_CORES-1:0] core_fill_poison;
  beat_data_t       [NUM_CORES-1:0] core_fill_data;
  logic             [NUM_CORES-1:0] core_active;
  err_report_t                      err;

  sp_bank_req_if bank_req[NUM_BANKS] ();
  sp_bank_rsp_if bank_rsp[NUM_BANKS] ();
  sp_core_snoop_if snoop ();

  sp_core_ports #(
      .SIZE(SIZE)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .quiesce          (quiesce),
      .quiesced         (quiesced),
      .core_req_valid   (core_req_valid),
      .core_req_op      (core_req_op),
      .core_req_txn     (core_req_txn),
      .core_req_addr    (core_req_addr),
      .core_req_credit  (core_req_credit),
      .core_wdata_valid (core_wdata_valid),
      .core_wdata_kind  (core_wdata_kind),
      .core_wdata_txn   (core_wdata_txn),
      .core_wdata_beat  (core_wdata_beat),
      .core_wdata_data  (core_wdata_data),
      .core_wdata_poison(core_wdata_poison),
      .core_wdata_credit(core_wdata_credit),
      .core_rsp_valid   (core_rsp_valid),
      .core_rsp_op      (core_rsp_op),
      .core_rsp_txn     (core_rsp_txn),
      .core_rsp_state   (core_rsp_state),
      .core_rsp_has_data(core_rsp_has_data),
      .core_rsp_credit  (core_rsp_credit),
      .core_snp_valid   (core_snp_valid),
      .core_snp_op      (core_snp_op),
      .core_snp_id      (core_snp_id),
      .core_snp_addr    (core_snp_addr),
      .core_snp_credit  (core_snp_credit),
      .core_fill_valid  (core_fill_valid),
      .core_fill_kind   (core_fill_kind),
      .core_fill_txn    (core_fill_txn),
      .core_fill_beat   (core_fill_beat),
      .core_fill_state  (core_fill_state),
      .core_fill_error  (core_fill_error),
      .core_fill_poison (core_fill_poison),
      .core_fill_data   (core_fill_data),
      .core_active      (core_active),
      .bank_req         (bank_req),
      .bank_rsp         (bank_rsp),
      .snoop            (snoop),
      .err              (err)
  );

  // Cores
  logic [NUM_CORES-1:0] core_idle;
  int                   held_credits[NUM_CORES][3];

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    coreport_core_bfm #(
        .CORE(c),
        .SIZE(SIZE)
    ) u_core (
        .clk         (clk),
        .rst         (rst),
        .req_valid   (core_req_valid[c]),
        .req_op      (core_req_op[c]),
        .req_txn     (core_req_txn[c]),
        .req_addr    (core_req_addr[c]),
        .req_credit  (core_req_credit[c]),
        .wdata_valid (core_wdata_valid[c]),
        .wdata_kind  (core_wdata_kind[c]),
        .wdata_txn   (core_wdata_txn[c]),
        .wdata_beat  (core_wdata_beat[c]),
        .wdata_data  (core_wdata_data[c]),
        .wdata_poison(core_wdata_poison[c]),
        .wdata_credit(core_wdata_credit[c]),
        .rsp_valid   (core_rsp_valid[c]),
        .rsp_op      (core_rsp_op[c]),
        .rsp_txn     (core_rsp_txn[c]),
        .rsp_state   (core_rsp_state[c]),
        .rsp_has_data(core_rsp_has_data[c]),
        .rsp_credit  (core_rsp_credit[c]),
        .snp_valid   (core_snp_valid[c]),
        .snp_op      (core_snp_op[c]),
        .snp_id      (core_snp_id[c]),
        .snp_addr    (core_snp_addr[c]),
        .snp_credit  (core_snp_credit[c]),
        .fill_valid  (core_fill_valid[c]),
        .fill_kind   (core_fill_kind[c]),
        .fill_txn    (core_fill_txn[c]),
        .fill_beat   (core_fill_beat[c]),
        .fill_state  (core_fill_state[c]),
        .fill_error  (core_fill_error[c]),
        .fill_poison (core_fill_poison[c]),
        .fill_data   (core_fill_data[c]),
        .active      (core_active[c])
    );

    always @(negedge clk) begin
      core_idle[c] = u_core.idle();
      for (int k = 0; k < 3; k++) begin
        held_credits[c][k] = u_core.held(k);
      end
    end
  end

  // Banks and their output buffers
  logic [NUM_BANKS-1:0] bank_any_valid;
  logic [NUM_BANKS-1:0] bank_taken;
  int                   bank_taken_core[NUM_BANKS];
  int                   bank_taken_txn [NUM_BANKS];
  int                   bank_lines_left[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    coreport_bank_model #(
        .BANK(b)
    ) u_bank (
        .clk(clk),
        .rst(rst),
        .req(bank_req[b]),
        .rsp(bank_rsp[b])
    );

    assign bank_any_valid[b] = |bank_req[b].valid;
    assign bank_taken[b] = bank_rsp[b].valid && bank_rsp[b].ready;
    assign bank_taken_core[b] = int'(bank_rsp[b].core);
    assign bank_taken_txn[b] = int'(bank_rsp[b].txn);

    always @(negedge clk) begin
      bank_lines_left[b] = u_bank.finished.size();
    end

    // A line for another core leaves while an older line for the hot core waits
    always @(posedge clk) begin
      if (!rst && hot_core >= 0 && dut.u_rsp_xbar.gen_buffer[b].u_buffer.send_valid &&
          int'(dut.u_rsp_xbar.gen_buffer[b].u_buffer.send_core) != hot_core &&
          dut.u_rsp_xbar.gen_buffer[b].u_buffer.holds[hot_core]) begin
        overtakes++;
      end
    end
  end

  // Cycles a line waits in a bank buffer while its core has room
  bit in_buffer[NUM_CORES][TXNS];
  int room_wait[NUM_CORES][TXNS];

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int t = 0; t < TXNS; t++) begin
          in_buffer[c][t] = 0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int t = 0; t < TXNS; t++) begin
          if (in_buffer[c][t] && dut.take_room[c] && !dut.u_rsp_xbar.core_accepted[c] &&
              !dut.take_valid[c]) begin
            room_wait[c][t]++;
          end
        end
        if (dut.take_valid[c]) begin
          int t;
          t = int'(dut.take_txn[c]);
          if (hot_core >= 0 && c != hot_core && room_wait[c][t] > other_latency_max) begin
            other_latency_max = room_wait[c][t];
          end
          in_buffer[c][t] = 0;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_taken[b]) begin
          in_buffer[bank_taken_core[b]][bank_taken_txn[b]] = 1;
          room_wait[bank_taken_core[b]][bank_taken_txn[b]] = 0;
        end
      end
    end
  end

  // Count cycles in which a snoop waits only for a fill that moves through the crossbar
  localparam int SNOOP_SLOTS = 4;
  longint moving_fill_holds = 0;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_moving_hold
    always @(posedge clk) begin
      if (!rst) begin
        for (int s = 0; s < SNOOP_SLOTS; s++) begin
          if (dut.gen_port[c].u_port.u_snoop.busy[s] && !dut.gen_port[c].u_port.u_snoop.sent[s] &&
              (dut.gen_port[c].u_port.u_snoop.match[s] & dut.gen_port[c].u_port.txn_filling) != '0 &&
              (dut.gen_port[c].u_port.u_snoop.match[s] & dut.gen_port[c].u_port.txn_ack_pending) == '0)
          begin
            moving_fill_holds++;
          end
        end
      end
    end
  end

  // Coherence engine
  coreport_engine_model u_engine (
      .clk  (clk),
      .rst  (rst),
      .snoop(snoop)
  );

  // Illegal opcode reports
  always @(posedge clk) begin
    if (!rst && err.valid) begin
      automatic int found = -1;
      if (err.kind != ERR_CORE_OPCODE) begin
        fail($sformatf("error report of kind %s", err.kind.name()));
      end
      foreach (illegal_addr[i]) begin
        if (illegal_addr[i] == err.addr) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("error report for %h with no illegal request", err.addr));
      end else begin
        illegal_addr.delete(found);
      end
    end
  end

  // Quiesce holds back request credits and requests
  logic                 quiesce_last = 1'b0;
  logic [NUM_BANKS-1:0] bank_valid_last = '0;

  always @(posedge clk) begin
    quiesce_last <= quiesce;
    bank_valid_last <= bank_any_valid;
    if (!rst && quiesce && quiesce_last && (|(bank_any_valid & ~bank_valid_last))) begin
      fail("request offered to a bank during quiesce");
    end
    if (!rst && quiesce && quiesce_last && (|core_req_credit)) begin
      fail("request credit returned during quiesce");
    end
  end

  // Quiesced against the traffic seen at the ports. A line is in the ports from the cycle after
  // a bank hands it over until its last fill transfer, and an illegal opcode until both its
  // report and its error completion have gone out.
  int     lines_open  [NUM_CORES][TXNS];
  int     illegal_open[NUM_CORES][TXNS];
  int     reports_open = 0;
  bit     taken_last = 0;
  longint quiesced_required = 0;
  longint quiesced_kept_low = 0;

  function automatic bit last_fill_transfer(int c);
    return core_fill_valid[c] && (core_fill_kind[c] != CORE_FILL_DATA || core_fill_beat[c]);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      foreach (lines_open[c, t]) begin
        lines_open[c][t]   = 0;
        illegal_open[c][t] = 0;
      end
      reports_open = 0;
      taken_last   = 0;
    end else begin
      automatic int lines = 0;
      automatic int illegal = reports_open;
      automatic bit busy;
      automatic bit expected;

      // Check this cycle against what earlier cycles left in flight
      foreach (lines_open[c, t]) begin
        lines += lines_open[c][t];
        illegal += illegal_open[c][t];
      end
      busy = (|bank_any_valid) || taken_last || lines != 0;
      expected = quiesce && quiesce_last && !busy;
      if (quiesced && !expected) begin
        fail($sformatf("quiesced high with quiesce %0b/%0b, %0d lines in the ports, offered %b",
                       quiesce_last, quiesce, lines + int'(taken_last), bank_any_valid));
      end else if (!quiesced && expected && illegal == 0) begin
        fail("quiesced low with nothing in flight from the second cycle of quiesce");
      end
      if (expected && illegal == 0) quiesced_required++;
      if (quiesce && quiesce_last && busy) quiesced_kept_low++;

      // Record this cycle's transfers
      taken_last = |bank_taken;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_taken[b]) lines_open[bank_taken_core[b]][bank_taken_txn[b]]++;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        automatic int t = int'(core_fill_txn[c]);
        if (last_fill_transfer(c)) begin
          if (lines_open[c][t] > 0) lines_open[c][t]--;
          else if (illegal_open[c][t] > 0) illegal_open[c][t]--;
        end
        if (core_req_valid[c] && core_req_op[c] > CORE_EVICT_CLEAN) begin
          illegal_open[c][int'(core_req_txn[c])]++;
          reports_open++;
        end
      end
      if (err.valid && reports_open > 0) reports_open--;
    end
  end

  // Common steps
  // Test steps change inputs at the falling edge, away from the sampling edge
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic run(string phase, int count);
    $display("[%0d] %s: %0d cycles", cycle, phase, count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      if (i % 2000 == 1999) begin
        $display("[%0d]   requests %0d fills %0d writebacks %0d snoops %0d/%0d errors %0d", cycle,
                 requests_sent, fills_done, wb_done, snoops_answered, snoops_sent, errors);
      end
    end
  endtask

  task automatic reset_node(int init_cycles);
    @(negedge clk);
    rst = 1'b1;
    init_done = 1'b0;
    junk_in_reset = 1;
    wait_cycles(6);
    junk_in_reset = 0;
    wait_cycles(2);
    clear_all();
    @(negedge clk);
    rst = 1'b0;
    for (int i = 0; i < init_cycles; i++) begin
      @(negedge clk);
      if (core_active != '0) begin
        fail("core_active high while the banks initialize");
      end
    end
    init_done = 1'b1;
    @(negedge clk);
    if (core_active != '1) begin
      fail("core_active did not rise the cycle after init_done");
    end
  endtask

  task automatic drain();
    int limit = 20000;
    traffic_on = '0;
    $display("[%0d] drain", cycle);
    while (limit > 0) begin
      int left = 0;
      @(negedge clk);
      foreach (bank_lines_left[b]) left += bank_lines_left[b];
      if (core_idle == '1 && left == 0 && u_engine.busy_count() == 0) begin
        break;
      end
      limit--;
    end
    if (limit == 0) begin
      fail("traffic did not drain");
    end
    wait_cycles(4);

    // Nothing may be left in flight
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (expect_at_bank[c][b].size() != 0) begin
          fail($sformatf(
               "core %0d has %0d requests that never reached bank %0d",
               c,
               expect_at_bank[c][b].size(),
               b
               ));
        end
      end
      for (int t = 0; t < TXNS; t++) begin
        if (ack_bank[c][t] >= 0) begin
          fail($sformatf(
               "core %0d txn %0d acknowledgment never reached bank %0d", c, t, ack_bank[c][t]));
        end
        if (fill_expected_valid[c][t]) begin
          fail($sformatf("core %0d txn %0d fill never arrived", c, t));
        end
      end
      if (answers[c].size() != 0) begin
        fail($sformatf("core %0d has %0d snoop answers the engine never saw", c, answers[c].size()
             ));
      end
    end
    if (illegal_addr.size() != 0) begin
      fail($sformatf("%0d illegal opcodes were never reported", illegal_addr.size()));
    end
  endtask

  task automatic finish(string test, string reason);
    $display("[%0d] requests %0d fills %0d writebacks %0d evicts %0d illegal %0d", cycle,
             requests_sent, fills_done, wb_done, evicts_seen, illegal_done);
    $display("[%0d] snoops sent %0d answered %0d held %0d data without credit %0d wb race %0d",
             cycle, snoops_sent, snoops_answered, snoops_held, snoop_data_no_credit, snoop_wb_race);
    if (reason != "") begin
      fail(reason);
    end
    if (errors == 0) begin
      $display("PASS %s", test);
    end else begin
      $display("FAIL %s: %0d errors", test, errors);
    end
    $finish;
  endtask

  // Credits granted after core_active rises
  task automatic check_grants();
    wait_cycles(8);
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (held_credits[c][0] != REQ_CREDITS || held_credits[c][1] != WDATA_CREDITS ||
          held_credits[c][2] != RSP_CREDITS) begin
        fail($sformatf(
             "core %0d holds %0d/%0d/%0d credits after activation",
             c,
             held_credits[c][0],
             held_credits[c][1],
             held_credits[c][2]
             ));
      end
    end
  endtask

  // Single reads with nothing else running
  task automatic unloaded_reads();
    bank_ready_percent = 100;
    bank_delay_min = 6;
    bank_delay_max = 6;
    bank_error_percent = 0;
    request_latency_max = 0;
    request_latency_min = 1000;
    fill_latency_max = 0;
    fill_latency_min = 1000;
    for (int i = 0; i < 16; i++) begin
      int c = i % NUM_CORES;
      @(negedge clk);
      case (c)
        0: void'(gen_core[0].u_core.send_directed(CORE_RD_SHARED, pool_addr(0, 200 + i)));
        1: void'(gen_core[1].u_core.send_directed(CORE_RD_SHARED, pool_addr(1, 200 + i)));
        2: void'(gen_core[2].u_core.send_directed(CORE_RD_SHARED, pool_addr(2, 200 + i)));
        3: void'(gen_core[3].u_core.send_directed(CORE_RD_SHARED, pool_addr(3, 200 + i)));
        4: void'(gen_core[4].u_core.send_directed(CORE_RD_SHARED, pool_addr(4, 200 + i)));
        5: void'(gen_core[5].u_core.send_directed(CORE_RD_SHARED, pool_addr(5, 200 + i)));
        6: void'(gen_core[6].u_core.send_directed(CORE_RD_SHARED, pool_addr(6, 200 + i)));
        default: void'(gen_core[7].u_core.send_directed(CORE_RD_SHARED, pool_addr(7, 200 + i)));
      endcase
      wait_cycles(30);
    end
    $display("[%0d] unloaded: request to bank %0d..%0d cycles, bank line to first beat %0d..%0d",
             cycle, request_latency_min, request_latency_max, fill_latency_min, fill_latency_max);
    if (request_latency_max != 1 || request_latency_min != 1) begin
      fail("request did not reach its bank in the cycle after acceptance");
    end
    if (fill_latency_max != 3 || fill_latency_min != 3) begin
      fail("first fill beat not three cycles after the bank offered the line");
    end
  endtask

  // The first request a core can send after core_active rises
  task automatic first_cycle_request();
    reset_node(5);
    void'(gen_core[0].u_core.send_directed(CORE_RD_SHARED, pool_addr(0, 300)));
    wait_cycles(40);
    if (fills_done == 0) begin
      fail("request in the first cycle after activation was not served");
    end
  endtask

  // Test sequences
  task automatic test_basic();
    longint required_before;
    reset_node(20);
    check_grants();
    unloaded_reads();
    first_cycle_request();

    // Random traffic with every opcode, and poisoned lines written back
    poison_percent = 20;
    bank_ready_percent = 70;
    bank_delay_min = 4;
    bank_delay_max = 20;
    bank_error_percent = 2;
    traffic_on = '1;
    run("random traffic", 6000);

    // Quiesce in the middle of traffic, then resume
    quiesce = 1'b1;
    run("quiesce", 300);
    quiesce = 1'b0;
    run("resume", 1000);

    // Reset in the middle of traffic
    $display("[%0d] reset under traffic", cycle);
    reset_node(30);
    traffic_on = '1;
    run("traffic after reset", 4000);
    drain();

    if (fills_done == 0 || wb_done == 0 || evicts_seen == 0 || illegal_done == 0) begin
      finish("coreport_basic", "some request kinds never completed");
    end
    $display("[%0d] %0d poisoned writeback beats sent", cycle, wb_poison_beats);
    if (wb_poison_beats == 0) begin
      fail("no poisoned writeback beat was sent");
    end

    // Quiesce with nothing in flight, so quiesced follows from the second cycle
    required_before = quiesced_required;
    quiesce = 1'b1;
    wait_cycles(4);
    quiesce = 1'b0;
    $display("[%0d] idle quiesce: quiesced high in %0d of 4 cycles", cycle,
             quiesced_required - required_before);
    if (quiesced_required - required_before != 3) begin
      fail("quiesced not required from the second cycle of an idle quiesce");
    end

    // Quiesce traffic with no illegal opcode, so quiesced must rise once the ports drain
    illegal_percent = 0;
    traffic_on = '1;
    run("traffic without illegal opcodes", 1000);
    required_before = quiesced_required;
    quiesce = 1'b1;
    run("quiesce until drained", 400);
    quiesce = 1'b0;
    if (quiesced_required == required_before) begin
      fail("the ports never drained during quiesce");
    end
    drain();
    $display("[%0d] quiesced checked: kept low %0d cycles with traffic in flight, required %0d",
             cycle, quiesced_kept_low, quiesced_required);
    if (quiesced_kept_low == 0) begin
      fail("no quiesce cycle had traffic in flight");
    end
    finish("coreport_basic", "");
  endtask

  task automatic test_crossbar();
    longint beats_before;
    longint window = 4000;
    real utilization;
    real ceiling;
    reset_node(10);

    // Streaming reads from every core
    reads_only = 1;
    req_percent = 100;
    illegal_percent = 0;
    evict_percent = 0;
    bank_ready_percent = 100;
    bank_delay_min = 6;
    bank_delay_max = 6;
    bank_error_percent = 0;
    ack_delay_max = 1;
    traffic_on = '1;
    run("warm-up", 500);
    beats_before = fill_beats;
    run("streaming reads", int'(window));
    // Each bank model sends one line a cycle, which caps the fill rate with few banks
    ceiling = 100.0 * real'(NUM_BANKS * BEATS_PER_LINE) / real'(NUM_CORES);
    if (ceiling > 100.0) begin
      ceiling = 100.0;
    end
    utilization = 100.0 * real'(fill_beats - beats_before) / real'(NUM_CORES * window);
    $display("[%0d] fill channel utilization %0.1f%% of a %0.1f%% ceiling", cycle, utilization,
             ceiling);
    if (utilization < 0.8 * ceiling) begin
      fail($sformatf("fill utilization %0.1f%% under 80%% of %0.1f%%", utilization, ceiling));
    end
    drain();

    // One busy core, fed from every bank, with light traffic elsewhere
    hot_core = 0;
    bank_delay_min = 2;
    bank_delay_max = 4;
    bank_ready_percent = 90;
    traffic_on = '1;
    run("hot core", 6000);
    drain();
    $display(
        "[%0d] other cores: a line waited at most %0d cycles while its core had room and took nothing, %0d overtakes",
        cycle, other_latency_max, overtakes);
    if (overtakes == 0) begin
      fail("no line ever passed a waiting line for the hot core");
    end
    if (other_latency_max > NUM_CORES) begin
      fail($sformatf("lines for other cores waited %0d cycles with room", other_latency_max));
    end
    finish("coreport_crossbar", "");
  endtask

  task automatic test_snoop();
    longint answered_before;
    snoop_credits = 3;
    pool_lines = 16;
    snoop_percent = 20;
    snoop_recent_percent = 70;
    ack_delay_max = 30;
    engine_ready_percent = 70;
    bank_error_percent = 0;
    illegal_percent = 1;
    poison_percent = 20;
    reset_node(10);
    traffic_on = '1;
    run("snoops with slow acknowledgments", 6000);

    // Stall the banks so writeback data uses up its credits
    bank_stalled = '1;
    answered_before = snoops_answered;
    snoop_data_no_credit = 0;
    writeback_first = 1;
    run("banks stalled", 800);
    $display("[%0d] while stalled: %0d snoops answered, %0d snoop beats sent without credit",
             cycle, snoops_answered - answered_before, snoop_data_no_credit);
    if (snoop_data_no_credit == 0 || snoops_answered == answered_before) begin
      fail("snoop data did not pass stalled writeback data");
    end
    bank_stalled = '0;
    writeback_first = 0;
    run("banks released", 3000);
    drain();
    if (snoops_held == 0) begin
      fail("no snoop ever waited for a fill acknowledgment");
    end
    $display("[%0d] %0d slot cycles held only by a fill moving through the crossbar", cycle,
             moving_fill_holds);
    if (moving_fill_holds == 0) begin
      fail("no snoop waited for a fill moving through the crossbar");
    end
    if (snoop_wb_race == 0) begin
      fail("no snoop met an outstanding writeback");
    end
    $display("[%0d] %0d poisoned snoop data beats sent", cycle, snoop_poison_beats);
    if (snoop_poison_beats == 0) begin
      fail("no poisoned snoop data beat was sent");
    end
    finish("coreport_snoop", "");
  endtask

  string test_name = "coreport_basic";

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("[%0d] %s", cycle, test_name);
    case (test_name)
      "coreport_basic": test_basic();
      "coreport_crossbar": test_crossbar();
      "coreport_snoop": test_snoop();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
  end

  // Give up on a hang
  localparam longint CYCLE_LIMIT = 200000;

  always @(negedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL %s: no end after %0d cycles", test_name, CYCLE_LIMIT);
      $finish;
    end
  end

endmodule
