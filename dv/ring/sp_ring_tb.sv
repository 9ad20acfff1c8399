// Ring stop testbench

module sp_ring_tb
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
#(
    parameter bit SLOT_OVERRIDE = 1'b0,
    parameter int REQ_SLOTS     = 2,
    parameter int SNP_SLOTS     = 2,
    parameter int RSP_SLOTS     = 2
);

  localparam int PORTS = NUM_NODES * NUM_CLASSES;
  localparam longint CYCLE_LIMIT = 1_000_000;
  localparam int FULL_QUIET_CYCLES = 300;

  // Clock and run control
  logic clk;
  logic init;
  logic checks_on;
  longint cycle;
  logic [NUM_NODES-1:0] stop_rst;
  epoch_t epoch;
  longint unsigned seed;
  longint unsigned tb_random;
  string test_name;
  string result_name;
  string phase;
  logic failing;
  logic stop_on_error;
  longint fail_cycle;
  int slots[NUM_CLASSES];
  int starve_bound;
  int delay_clockwise[NUM_NODES];
  int delay_counter[NUM_NODES];
  int max_delay;

  // Stimulus controls
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] traffic_enable;
  int traffic_rate[NUM_NODES][NUM_CLASSES];
  int data_percent[NUM_CLASSES];
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] force_one;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] force_at_link_up;
  int sink_percent[NUM_NODES][NUM_CLASSES];
  logic draining;
  logic watchdog_on;
  longint age_from;
  logic idle_gate_check;
  logic measure_idle;
  logic measure_links;
  logic latency_check;

  // Observed
  logic [NUM_NODES-1:0] gate_enable;
  logic [NUM_NODES-1:0] links_ready;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] pending;
  int accepted[NUM_NODES][NUM_CLASSES];
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] inject_valid;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] inject_ready;
  msg_hdr_t inject_hdr[NUM_NODES][NUM_CLASSES];
  line_data_t inject_data[NUM_NODES][NUM_CLASSES];
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] eject_valid;
  logic [NUM_NODES-1:0][NUM_CLASSES-1:0] eject_ready;
  msg_hdr_t eject_hdr[NUM_NODES][NUM_CLASSES];
  line_data_t eject_data[NUM_NODES][NUM_CLASSES];
  int held_clockwise[NUM_NODES][NUM_CLASSES];
  int held_counter[NUM_NODES][NUM_CLASSES];
  int outstanding_clockwise[NUM_NODES][NUM_CLASSES];
  int outstanding_counter[NUM_NODES][NUM_CLASSES];
  longint flits_clockwise[NUM_NODES];
  longint flits_counter[NUM_NODES];
  longint class_flits_clockwise[NUM_NODES][NUM_CLASSES];
  longint class_flits_counter[NUM_NODES][NUM_CLASSES];
  longint link_cycles_clockwise[NUM_NODES];
  longint link_cycles_counter[NUM_NODES];
  longint idle_cycles[NUM_NODES];
  longint gate_closed_cycles[NUM_NODES];
  logic [NUM_NODES-1:0] slots_settled;

  sp_link_if east_out[NUM_NODES] ();
  sp_link_if west_out[NUM_NODES] ();
  sp_link_if east_in[NUM_NODES] ();
  sp_link_if west_in[NUM_NODES] ();
  sp_msg_if inject[PORTS] ();
  sp_msg_if eject[PORTS] ();

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    if (init) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Stops, link models and router models
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node
    localparam int NEXT = (n + 1) % NUM_NODES;

    if (SLOT_OVERRIDE) begin : g_stop
      sp_ring_stop #(
          .REQ_SLOTS(REQ_SLOTS),
          .SNP_SLOTS(SNP_SLOTS),
          .RSP_SLOTS(RSP_SLOTS)
      ) u_stop (
          .clk        (clk),
          .rst        (stop_rst[n]),
          .node_id    (node_id_t'(n)),
          .test_enable(1'b0),
          .idle_limit ('0),
          .east_out   (east_out[n]),
          .west_out   (west_out[n]),
          .east_in    (east_in[n]),
          .west_in    (west_in[n]),
          .inject_req (inject[n*NUM_CLASSES+int'(CLASS_REQ)]),
          .inject_snp (inject[n*NUM_CLASSES+int'(CLASS_SNP)]),
          .inject_rsp (inject[n*NUM_CLASSES+int'(CLASS_RSP)]),
          .eject_req  (eject[n*NUM_CLASSES+int'(CLASS_REQ)]),
          .eject_snp  (eject[n*NUM_CLASSES+int'(CLASS_SNP)]),
          .eject_rsp  (eject[n*NUM_CLASSES+int'(CLASS_RSP)]),
          .gate_enable(gate_enable[n])
      );
    end else begin : g_stop
      sp_ring_stop u_stop (
          .clk        (clk),
          .rst        (stop_rst[n]),
          .node_id    (node_id_t'(n)),
          .test_enable(1'b0),
          .idle_limit ('0),
          .east_out   (east_out[n]),
          .west_out   (west_out[n]),
          .east_in    (east_in[n]),
          .west_in    (west_in[n]),
          .inject_req (inject[n*NUM_CLASSES+int'(CLASS_REQ)]),
          .inject_snp (inject[n*NUM_CLASSES+int'(CLASS_SNP)]),
          .inject_rsp (inject[n*NUM_CLASSES+int'(CLASS_RSP)]),
          .eject_req  (eject[n*NUM_CLASSES+int'(CLASS_REQ)]),
          .eject_snp  (eject[n*NUM_CLASSES+int'(CLASS_SNP)]),
          .eject_rsp  (eject[n*NUM_CLASSES+int'(CLASS_RSP)]),
          .gate_enable(gate_enable[n])
      );
    end

    sp_ring_link_model u_link_clockwise (
        .clk       (clk),
        .delay     (delay_clockwise[n]),
        .upstream  (east_out[n]),
        .downstream(west_in[NEXT])
    );

    sp_ring_link_model u_link_counter (
        .clk       (clk),
        .delay     (delay_counter[n]),
        .upstream  (west_out[NEXT]),
        .downstream(east_in[n])
    );

    assign links_ready[n] = east_out[n].ready && west_out[n].ready && east_in[n].ready &&
        west_in[n].ready;

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      sp_ring_traffic #(
          .NODE     (node_id_t'(n)),
          .MSG_CLASS(msg_class_e'(c))
      ) u_traffic (
          .clk             (clk),
          .init            (init),
          .rst             (stop_rst[n]),
          .seed            (seed),
          .epoch           (epoch),
          .enable          (traffic_enable[n][c]),
          .rate            (traffic_rate[n][c]),
          .data_percent    (data_percent[c]),
          .force_one       (force_one[n][c]),
          .force_at_link_up(force_at_link_up[n][c]),
          .links_ready     (links_ready[n]),
          .inject          (inject[n*NUM_CLASSES+c]),
          .accepted        (accepted[n][c]),
          .pending         (pending[n][c])
      );

      sp_ring_sink #(
          .STREAM(n * NUM_CLASSES + c)
      ) u_sink (
          .clk          (clk),
          .init         (init),
          .seed         (seed),
          .ready_percent(sink_percent[n][c]),
          .eject        (eject[n*NUM_CLASSES+c])
      );

      assign inject_valid[n][c] = inject[n*NUM_CLASSES+c].valid;
      assign inject_ready[n][c] = inject[n*NUM_CLASSES+c].ready;
      assign inject_hdr[n][c] = inject[n*NUM_CLASSES+c].hdr;
      assign inject_data[n][c] = inject[n*NUM_CLASSES+c].data;
      assign eject_valid[n][c] = eject[n*NUM_CLASSES+c].valid;
      assign eject_ready[n][c] = eject[n*NUM_CLASSES+c].ready;
      assign eject_hdr[n][c] = eject[n*NUM_CLASSES+c].hdr;
      assign eject_data[n][c] = eject[n*NUM_CLASSES+c].data;
    end

    // Checkers of the two bundles arriving at the next stop and at this one
    sp_ring_bundle_checker u_bundle_clockwise (
        .clk                 (clk),
        .checks_on           (checks_on),
        .measure             (measure_links),
        .sender              (node_id_t'(n)),
        .clockwise           (1'b1),
        .bundle              (west_in[NEXT]),
        .receiver_rst        (stop_rst[NEXT]),
        .receiver_ready      (east_out[NEXT].ready),
        .receiver_gate_enable(gate_enable[NEXT]),
        .flit_cycles         (flits_clockwise[n]),
        .class_flits         (class_flits_clockwise[n]),
        .measured_cycles     (link_cycles_clockwise[n])
    );

    sp_ring_bundle_checker u_bundle_counter (
        .clk                 (clk),
        .checks_on           (checks_on),
        .measure             (measure_links),
        .sender              (node_id_t'(NEXT)),
        .clockwise           (1'b0),
        .bundle              (east_in[n]),
        .receiver_rst        (stop_rst[n]),
        .receiver_ready      (east_out[n].ready),
        .receiver_gate_enable(gate_enable[n]),
        .flit_cycles         (flits_counter[n]),
        .class_flits         (class_flits_counter[n]),
        .measured_cycles     (link_cycles_counter[n])
    );

    sp_ring_credit_checker u_credit_clockwise (
        .clk         (clk),
        .checks_on   (checks_on),
        .sender      (node_id_t'(n)),
        .clockwise   (1'b1),
        .slots       (slots),
        .sender_rst  (stop_rst[n]),
        .receiver_rst(stop_rst[NEXT]),
        .forward_out (east_out[n]),
        .forward_in  (west_in[NEXT]),
        .reverse_out (west_out[NEXT]),
        .reverse_in  (east_in[n]),
        .held        (held_clockwise[n]),
        .outstanding (outstanding_clockwise[n])
    );

    sp_ring_credit_checker u_credit_counter (
        .clk         (clk),
        .checks_on   (checks_on),
        .sender      (node_id_t'(NEXT)),
        .clockwise   (1'b0),
        .slots       (slots),
        .sender_rst  (stop_rst[NEXT]),
        .receiver_rst(stop_rst[n]),
        .forward_out (west_out[NEXT]),
        .forward_in  (east_in[n]),
        .reverse_out (east_out[n]),
        .reverse_in  (west_in[NEXT]),
        .held        (held_counter[n]),
        .outstanding (outstanding_counter[n])
    );

    sp_ring_stop_monitor u_monitor (
        .clk               (clk),
        .checks_on         (checks_on),
        .cycle             (cycle),
        .priority_check    (draining),
        .node              (node_id_t'(n)),
        .rst               (stop_rst[n]),
        .links_ready       (links_ready[n]),
        .slots_settled     (slots_settled[n]),
        .gate_enable       (gate_enable[n]),
        .idle_gate_check   (idle_gate_check),
        .measure_idle      (measure_idle),
        .east_out          (east_out[n]),
        .west_out          (west_out[n]),
        .east_in           (east_in[n]),
        .west_in           (west_in[n]),
        .inject_valid      (inject_valid[n]),
        .inject_ready      (inject_ready[n]),
        .inject_hdr        (inject_hdr[n]),
        .eject_valid       (eject_valid[n]),
        .eject_ready       (eject_ready[n]),
        .eject_hdr         (eject_hdr[n]),
        .eject_data        (eject_data[n]),
        .idle_cycles       (idle_cycles[n]),
        .gate_closed_cycles(gate_closed_cycles[n])
    );
  end

  // Every slot of both arriving links free and returned to its sender's side of the link
  always_comb begin
    for (int n = 0; n < NUM_NODES; n++) begin
      slots_settled[n] = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (outstanding_clockwise[(n+NUM_NODES-1)%NUM_NODES][c] != slots[c])
          slots_settled[n] = 1'b0;
        if (outstanding_counter[n][c] != slots[c]) slots_settled[n] = 1'b0;
      end
    end
  end

  sp_ring_scoreboard u_scoreboard (
      .clk            (clk),
      .checks_on      (checks_on),
      .cycle          (cycle),
      .epoch          (epoch),
      .stop_rst       (stop_rst),
      .links_ready    (links_ready),
      .inject_valid   (inject_valid),
      .inject_ready   (inject_ready),
      .inject_hdr     (inject_hdr),
      .inject_data    (inject_data),
      .eject_valid    (eject_valid),
      .eject_ready    (eject_ready),
      .eject_hdr      (eject_hdr),
      .eject_data     (eject_data),
      .draining       (draining),
      .watchdog_on    (watchdog_on),
      .age_from       (age_from),
      .starve_bound   (starve_bound),
      .latency_check  (latency_check),
      .delay_clockwise(delay_clockwise),
      .delay_counter  (delay_counter)
  );

  // Offers in the first cycle out of reset and the first cycle after link start-up
  logic [NUM_NODES-1:0] rst_before;
  logic [NUM_NODES-1:0] links_before;
  logic [NUM_NODES-1:0] links_rose;
  logic                 probe_reset;
  int                   first_offers;

  always @(posedge clk) begin
    if (init) begin
      first_offers = 0;
    end else if (probe_reset) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        logic request_offered;
        logic response_offered;
        request_offered = inject_valid[n][CLASS_REQ] &&
            (inject_hdr[n][CLASS_REQ].addr[LINE_ADDR_BITS-1-:EPOCH_BITS] == epoch);
        response_offered = inject_valid[n][CLASS_RSP] &&
            (inject_hdr[n][CLASS_RSP].addr[LINE_ADDR_BITS-1-:EPOCH_BITS] == epoch);
        if (rst_before[n] && !stop_rst[n]) begin
          if (request_offered) first_offers++;
          else report_error($sformatf("testbench offered node %0d no request as it left reset", n));
        end
        if (links_rose[n]) begin
          if (response_offered) first_offers++;
          else report_error($sformatf("testbench offered node %0d no response at link start", n));
        end
      end
    end
    rst_before   <= stop_rst;
    links_before <= links_ready;
    links_rose   <= links_ready & ~links_before;
  end

  // End the run shortly after the first error
  always @(posedge clk) begin
    if (init) begin
      failing <= 1'b0;
    end else if (!failing && (error_count != 0) && stop_on_error) begin
      failing <= 1'b1;
      fail_cycle <= cycle + 100;
    end else if (failing && (cycle >= fail_cycle)) begin
      finish_run();
    end else if (cycle > CYCLE_LIMIT) begin
      report_error($sformatf("run passed %0d cycles in phase %s", CYCLE_LIMIT, phase));
    end
  end

  function automatic void finish_run();
    $display("[%0t] cycle %0d: %0d errors", $time, cycle, error_count);
    if (error_count == 0) $display("PASS %s", result_name);
    else $display("FAIL %s: %s", result_name, first_error);
    $finish;
  endfunction

  function automatic string percent(longint part, longint whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  // Stimulus helpers
  function automatic int unsigned draw(int unsigned limit);
    tb_random = advance(tb_random);
    return below(mix(tb_random), limit);
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_phase(string name);
    phase = name;
    $display("[%0t] cycle %0d: %s", $time, cycle, name);
  endtask

  task automatic set_sinks(int ready_percent);
    for (int n = 0; n < NUM_NODES; n++)
      for (int c = 0; c < NUM_CLASSES; c++) sink_percent[n][c] <= ready_percent;
    draining <= (ready_percent >= 100);
    idle_gate_check <= (ready_percent >= 100);
  endtask

  task automatic set_random_sinks(int low, int high);
    for (int n = 0; n < NUM_NODES; n++)
      for (int c = 0; c < NUM_CLASSES; c++) sink_percent[n][c] <= low + int'(draw(high - low + 1));
    draining <= 1'b0;
    idle_gate_check <= 1'b0;
  endtask

  task automatic stop_traffic();
    traffic_enable <= '0;
  endtask

  // Draw a rate per model: light, medium or back to back
  task automatic start_random_traffic();
    string rates;
    rates = "";
    for (int n = 0; n < NUM_NODES; n++)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int rate;
        int load;
        load = int'(draw(3));
        case (load)
          0: rate = 20 + int'(draw(80));
          1: rate = 100 + int'(draw(300));
          default: rate = 1000;
        endcase
        traffic_rate[n][c] <= rate;
        rates = {rates, $sformatf(" %0d", rate)};
      end
    traffic_enable <= '1;
    $display("  injection rates per mille, node by node:%s", rates);
  endtask

  task automatic start_uniform_traffic(int rate);
    for (int n = 0; n < NUM_NODES; n++)
      for (int c = 0; c < NUM_CLASSES; c++) traffic_rate[n][c] <= rate;
    traffic_enable <= '1;
  endtask

  // Assert reset everywhere, then release each stop after its own skew
  task automatic reset_ring(int hold, int max_skew, logic mid_run);
    int release_at[NUM_NODES];
    int longest;
    longest = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      release_at[n] = hold + int'(draw(max_skew + 1));
      if (release_at[n] > longest) longest = release_at[n];
    end
    $display("[%0t] cycle %0d: reset held %0d cycles, released at %0d %0d %0d %0d", $time, cycle,
             hold, release_at[0], release_at[1], release_at[2], release_at[3]);
    stop_rst <= '1;
    if (mid_run) epoch <= epoch + 1'b1;
    for (int t = 1; t <= longest; t++) begin
      step();
      if (!mid_run && (t == hold)) checks_on <= 1'b1;
      for (int n = 0; n < NUM_NODES; n++) if (release_at[n] == t) stop_rst[n] <= 1'b0;
    end
    step();
  endtask

  task automatic wait_links_up(int limit);
    int waited;
    waited = 0;
    while (links_ready != '1) begin
      step();
      waited++;
      if (waited > limit) begin
        report_error($sformatf(
                     "links not ready %0d cycles after reset (ready %b)", limit, links_ready));
        return;
      end
    end
  endtask

  function automatic int messages_pending();
    int count;
    count = count_messages_in_flight();
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int c = 0; c < NUM_CLASSES; c++) if (pending[n][c]) count++;
    end
    return count;
  endfunction

  // Wait for every message to arrive, then for credits to come home
  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while (messages_pending() != 0) begin
      step();
      waited++;
      if (waited > limit) begin
        report_error(
            $sformatf(
            "%0d messages still in flight %0d cycles into %s", messages_pending(), limit, phase));
        report_lost();
        return;
      end
    end
    step(4 * max_delay + 40);
  endtask

  function automatic void report_lost();
    int shown;
    shown = 0;
    foreach (in_flight[id]) begin
      msg_record_t record;
      record = in_flight[id];
      if (shown < 8)
        $display(
            "  lost %s to node %0d, injected at cycle %0d",
            id_text(
                id
            ),
            record.hdr.dst_node,
            record.inject_cycle
        );
      shown++;
    end
  endfunction

  // Every slot returned and every credit back at its sender
  function automatic void check_settled();
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((held_clockwise[n][c] != slots[c]) || (outstanding_clockwise[n][c] != slots[c]))
          report_error($sformatf(
                       "link %0d to %0d class %0d: %0d credits held, %0d returned of %0d",
                       n,
                       (n + 1) % NUM_NODES,
                       c,
                       held_clockwise[n][c],
                       outstanding_clockwise[n][c],
                       slots[c]
                       ));
        if ((held_counter[n][c] != slots[c]) || (outstanding_counter[n][c] != slots[c]))
          report_error($sformatf(
                       "link %0d to %0d class %0d: %0d credits held, %0d returned of %0d",
                       (n + 1) % NUM_NODES,
                       n,
                       c,
                       held_counter[n][c],
                       outstanding_counter[n][c],
                       slots[c]
                       ));
      end
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      if (gate_enable[n]) report_error($sformatf("node %0d gate still open after draining", n));
    end
  endfunction

  function automatic void report_delivery();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real mean;
      mean = (u_scoreboard.delivered[c] == 0) ? 0.0 :
          real'(u_scoreboard.latency_sum[c]) / real'(u_scoreboard.delivered[c]);
      $display("  class %0d: %0d injected, %0d delivered, latency mean %0.1f max %0d", c,
               u_scoreboard.injected[c], u_scoreboard.delivered[c], mean,
               u_scoreboard.latency_max[c]);
      $display("  class %0d: longest injection wait %0d cycles", c, u_scoreboard.wait_max[c]);
    end
  endfunction

  function automatic longint total_delivered();
    longint total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total += u_scoreboard.delivered[c];
    return total;
  endfunction

  // Run traffic with the error and drain checks shared by every test
  task automatic run_phase(string name, int cycles);
    set_phase(name);
    step(cycles);
  endtask

  task automatic drain_and_check(string name);
    set_phase(name);
    stop_traffic();
    set_sinks(100);
    age_from <= cycle;
    watchdog_on <= 1'b1;
    wait_drained(20000);
    check_settled();
  endtask

  // Tests
  task automatic test_random(int cycles);
    set_sinks(100);
    for (int part = 0; part < 4; part++) begin
      start_random_traffic();
      run_phase($sformatf("random traffic part %0d, %0d cycles", part, cycles / 4), cycles / 4);
      $display("[%0t] cycle %0d: %0d delivered, %0d in flight", $time, cycle, total_delivered(),
               messages_pending());
    end
    drain_and_check("drain");
    report_delivery();
  endtask

  task automatic test_backpressure(int cycles);
    int quiet;
    int waited;
    int accepted_before;
    int accepted_now;

    set_random_sinks(20, 80);
    start_random_traffic();
    run_phase("random ejection stalls", cycles);
    $display("[%0t] cycle %0d: %0d delivered, %0d in flight", $time, cycle, total_delivered(),
             messages_pending());

    // Stop draining until no stop accepts an injection
    set_phase("ejection stopped, filling every buffer");
    set_sinks(0);
    watchdog_on <= 1'b0;
    start_uniform_traffic(1000);
    quiet = 0;
    waited = 0;
    accepted_before = 0;
    while (quiet < FULL_QUIET_CYCLES) begin
      step();
      waited++;
      accepted_now = 0;
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int c = 0; c < NUM_CLASSES; c++) accepted_now += accepted[n][c];
      end
      quiet = (accepted_now == accepted_before) ? quiet + 1 : 0;
      accepted_before = accepted_now;
      if (waited > 50000) begin
        report_error("injections still accepted 50000 cycles after ejection stopped");
        break;
      end
    end
    $display("[%0t] cycle %0d: full after %0d cycles, %0d messages held in the ring", $time, cycle,
             waited - FULL_QUIET_CYCLES, count_messages_in_flight());
    for (int n = 0; n < NUM_NODES; n++) begin
      int previous;
      previous = (n + NUM_NODES - 1) % NUM_NODES;
      $display("  node %0d: credits held clockwise %0d %0d %0d, counter-clockwise %0d %0d %0d", n,
               held_clockwise[n][0], held_clockwise[n][1], held_clockwise[n][2],
               held_counter[previous][0], held_counter[previous][1], held_counter[previous][2]);
    end

    // Drain at full rate with no new messages
    drain_and_check("draining at full rate");
    report_delivery();
  endtask

  task automatic test_reset(int cycles);
    set_sinks(100);
    for (int round = 0; round < 2; round++) begin
      start_random_traffic();
      run_phase($sformatf("traffic before reset %0d", round), cycles);

      // Reset the whole ring in mid-traffic
      set_phase($sformatf("ring reset %0d", round));
      for (int n = 0; n < NUM_NODES; n++) begin
        force_one[n][CLASS_REQ] <= 1'b1;
        force_one[n][CLASS_SNP] <= 1'b1;
        force_at_link_up[n][CLASS_RSP] <= 1'b1;
      end
      traffic_enable <= '0;
      probe_reset <= 1'b1;
      // Short pulses leave flits and credits from before the reset in flight on the links
      reset_ring(1 + int'(draw(20)), 7, 1'b1);
      force_one <= '0;
      age_from  <= cycle;
      wait_links_up(200);
      step(2);
      probe_reset <= 1'b0;
      force_at_link_up <= '0;
      start_random_traffic();
      run_phase($sformatf("traffic after reset %0d", round), cycles);
    end
    drain_and_check("drain");
    report_delivery();
    $display("  %0d messages offered in the first cycle out of reset or after link start-up",
             first_offers);
    if (first_offers != 4 * NUM_NODES)
      report_error($sformatf("expected %0d first-cycle offers, saw %0d", 4 * NUM_NODES, first_offers
                   ));
  endtask

  task automatic idle_window(int cycles);
    measure_idle <= 1'b1;
    step(cycles);
    measure_idle <= 1'b0;
    step();
  endtask

  task automatic test_gate(int cycles);
    set_sinks(100);
    set_phase("idle after link start-up");
    idle_window(400);

    set_phase("single messages with idle gaps");
    latency_check <= 1'b1;
    for (int i = 0; i < 64; i++) begin
      int node;
      int port;
      node = int'(draw(NUM_NODES));
      port = int'(draw(NUM_CLASSES));
      force_one[node][port] <= 1'b1;
      step();
      force_one[node][port] <= 1'b0;
      step();
      wait_drained(2000);
      idle_window(20 + int'(draw(200)));
    end
    latency_check <= 1'b0;
    $display("  %0d single messages matched the idle latencies", u_scoreboard.latency_checked);
    if (u_scoreboard.latency_checked != 64)
      report_error($sformatf(
                   "idle latency checked on %0d of 64 messages", u_scoreboard.latency_checked));

    start_random_traffic();
    run_phase("traffic burst", cycles);
    drain_and_check("drain");
    set_phase("idle after the burst");
    idle_window(400);

    report_delivery();
    for (int n = 0; n < NUM_NODES; n++) begin
      string share;
      share = percent(gate_closed_cycles[n], idle_cycles[n]);
      $display("  node %0d: gate closed in %s of %0d idle cycles", n, share, idle_cycles[n]);
    end
  endtask

  task automatic test_util(int cycles);
    longint delivered_start;
    longint delivered_window;
    longint class_total[NUM_CLASSES];
    longint flit_total;

    // Offer 1.66 flits per node and cycle, a little above what the ring carries, three quarters
    // of them responses
    set_sinks(100);
    for (int n = 0; n < NUM_NODES; n++) begin
      traffic_rate[n][CLASS_REQ] <= 200;
      traffic_rate[n][CLASS_SNP] <= 135;
      traffic_rate[n][CLASS_RSP] <= 534;
    end
    data_percent[CLASS_REQ] <= 20;
    data_percent[CLASS_SNP] <= 0;
    data_percent[CLASS_RSP] <= 67;
    traffic_enable <= '1;
    $display("  offered per node and cycle: 0.200 requests (20%% with data), 0.135 snoops,");
    $display("  0.534 responses (67%% with data), 75%% of the offered flits");
    run_phase("response-heavy warm-up", 2000);

    set_phase($sformatf("measuring %0d cycles", cycles));
    delivered_start = total_delivered();
    measure_links <= 1'b1;
    step(cycles);
    measure_links <= 1'b0;
    delivered_window = total_delivered() - delivered_start;
    step();

    flit_total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_total[c] = 0;
      for (int n = 0; n < NUM_NODES; n++) begin
        class_total[c] += class_flits_clockwise[n][c] + class_flits_counter[n][c];
      end
      flit_total += class_total[c];
    end
    $display("ring_util: link delay 12, slots %0d %0d %0d", slots[0], slots[1], slots[2]);
    $display("  | link | flit cycles | utilization |");
    for (int n = 0; n < NUM_NODES; n++) begin
      $display("  | %0d to %0d clockwise | %0d | %s |", n, (n + 1) % NUM_NODES, flits_clockwise[n],
               percent(flits_clockwise[n], link_cycles_clockwise[n]));
      $display("  | %0d to %0d counter-clockwise | %0d | %s |", (n + 1) % NUM_NODES, n,
               flits_counter[n], percent(flits_counter[n], link_cycles_counter[n]));
    end
    $display("  flit share: request %s, snoop %s, response %s", percent(class_total[0], flit_total
             ), percent(class_total[1], flit_total), percent(class_total[2], flit_total));
    $display("  messages delivered per cycle: %0.3f (%0d in %0d cycles)",
             real'(delivered_window) / real'(cycles), delivered_window, cycles);

    drain_and_check("drain");
    report_delivery();
  endtask

  // Main sequence
  initial begin
    int cycles;
    int forced_delay;
    int max_slots;

    init = 1'b1;
    checks_on = 1'b0;
    stop_rst = '1;
    epoch = '0;
    phase = "start";
    traffic_enable = '0;
    force_one = '0;
    force_at_link_up = '0;
    draining = 1'b0;
    watchdog_on = 1'b0;
    age_from = 0;
    idle_gate_check = 1'b0;
    measure_idle = 1'b0;
    measure_links = 1'b0;
    latency_check = 1'b0;
    probe_reset = 1'b0;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        traffic_rate[n][c] = 0;
        sink_percent[n][c] = 100;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) data_percent[c] = 50;

    if (!$value$plusargs("test=%s", test_name)) test_name = "ring_random";
    if (!$value$plusargs("name=%s", result_name)) result_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 0;
    if (!$value$plusargs("delay=%d", forced_delay)) forced_delay = 0;
    // Finish the measurement even after an error, which still fails the run at its end
    stop_on_error = (test_name != "ring_util");
    if (test_name == "ring_util") forced_delay = MAX_LINK_DELAY;
    tb_random = seed_stream(seed, 1000);

    // Draw the link delays
    max_delay = 1;
    for (int n = 0; n < NUM_NODES; n++) begin
      delay_clockwise[n] = (forced_delay != 0) ? forced_delay : 1 + int'(draw(MAX_LINK_DELAY));
      delay_counter[n]   = (forced_delay != 0) ? forced_delay : 1 + int'(draw(MAX_LINK_DELAY));
      if (delay_clockwise[n] > max_delay) max_delay = delay_clockwise[n];
      if (delay_counter[n] > max_delay) max_delay = delay_counter[n];
    end
    $display("%s seed %0d", test_name, seed);
    for (int n = 0; n < NUM_NODES; n++) begin
      $display("  link delay %0d to %0d: %0d cycles, %0d to %0d: %0d cycles", n,
               (n + 1) % NUM_NODES, delay_clockwise[n], (n + 1) % NUM_NODES, n, delay_counter[n]);
    end

    // An injection waits 16 cycles and one message, then needs two slots freed downstream. At
    // worst that takes, at each of the four stops, a credit round trip with three cycles of
    // pipeline per stop and the move of a full buffer.
    slots[CLASS_REQ] = g_node[0].g_stop.u_stop.REQ_SLOTS;
    slots[CLASS_SNP] = g_node[0].g_stop.u_stop.SNP_SLOTS;
    slots[CLASS_RSP] = g_node[0].g_stop.u_stop.RSP_SLOTS;
    max_slots = 0;
    for (int c = 0; c < NUM_CLASSES; c++) if (slots[c] > max_slots) max_slots = slots[c];
    starve_bound = STARVE_WAIT + MESSAGE_FLITS +
        NUM_NODES * (2 * max_delay + 2 * STOP_PIPELINE + MESSAGE_FLITS * max_slots);
    $display("  slots per class %0d %0d %0d, injection wait bound %0d cycles", slots[0], slots[1],
             slots[2], starve_bound);

    step(2);
    init <= 1'b0;
    step(2);
    set_phase("initial reset");
    reset_ring(MAX_LINK_DELAY + 8, 3, 1'b0);
    wait_links_up(200);
    age_from <= cycle;
    watchdog_on <= 1'b1;
    set_phase("links ready");

    case (test_name)
      "ring_random": test_random((cycles != 0) ? cycles : 40000);
      "ring_backpressure": test_backpressure((cycles != 0) ? cycles : 6000);
      "ring_reset": test_reset((cycles != 0) ? cycles : 3000);
      "ring_gate": test_gate((cycles != 0) ? cycles : 2000);
      "ring_util": test_util((cycles != 0) ? cycles : 20000);
      default: report_error($sformatf("unknown test %s", test_name));
    endcase
    step();
    finish_run();
  end

endmodule
