// End-to-end message scoreboard

module sp_ring_scoreboard
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
(
    input logic                                        clk,
    input logic                                        checks_on,
    input longint                                      cycle,
    input epoch_t                                      epoch,
    input logic       [NUM_NODES-1:0]                  stop_rst,
    input logic       [NUM_NODES-1:0]                  links_ready,
    input logic       [NUM_NODES-1:0][NUM_CLASSES-1:0] inject_valid,
    input logic       [NUM_NODES-1:0][NUM_CLASSES-1:0] inject_ready,
    input msg_hdr_t                                    inject_hdr     [NUM_NODES][NUM_CLASSES],
    input line_data_t                                  inject_data    [NUM_NODES][NUM_CLASSES],
    input logic       [NUM_NODES-1:0][NUM_CLASSES-1:0] eject_valid,
    input logic       [NUM_NODES-1:0][NUM_CLASSES-1:0] eject_ready,
    input msg_hdr_t                                    eject_hdr      [NUM_NODES][NUM_CLASSES],
    input line_data_t                                  eject_data     [NUM_NODES][NUM_CLASSES],
    input logic                                        draining,
    input logic                                        watchdog_on,
    input longint                                      age_from,
    input int                                          starve_bound,
    input logic                                        latency_check,
    input int                                          delay_clockwise[NUM_NODES],
    input int                                          delay_counter  [NUM_NODES]
);

  // Delivery statistics
  longint  delivered         [NUM_CLASSES];
  longint  latency_sum       [NUM_CLASSES];
  longint  latency_max       [NUM_CLASSES];
  longint  injected          [NUM_CLASSES];
  longint  ignored_old;
  int      latency_checked;
  int      wait_max          [NUM_CLASSES];

  // Injection wait tracking
  logic    waiting           [  NUM_NODES] [NUM_CLASSES];
  msg_id_t waiting_id        [  NUM_NODES] [NUM_CLASSES];
  longint  waiting_since     [  NUM_NODES] [NUM_CLASSES];
  logic    starve_reported   [  NUM_NODES] [NUM_CLASSES];
  longint  draining_since;
  logic    draining_seen;
  longint  links_up_since    [  NUM_NODES];
  logic    links_up_seen     [  NUM_NODES];
  epoch_t  epoch_seen;
  logic    watchdog_reported;

  function automatic void clear_statistics();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      delivered[c] = 0;
      latency_sum[c] = 0;
      latency_max[c] = 0;
      injected[c] = 0;
      wait_max[c] = 0;
    end
    ignored_old = 0;
    latency_checked = 0;
  endfunction

  // Inject transfer to eject valid through idle stops: one hop, then a pass per further hop
  function automatic int idle_latency(node_id_t src, node_id_t dst, logic has_data);
    logic     clockwise = route_clockwise(src, dst);
    int       hops = (node_id_t'(dst - src) == 2'd2) ? 2 : 1;
    int       cycles = has_data ? IDLE_HOP_DATA_CYCLES : IDLE_HOP_CYCLES;
    node_id_t stop = src;
    for (int hop = 0; hop < hops; hop++) begin
      cycles += clockwise ? delay_clockwise[stop] : delay_counter[node_id_t'(stop-1'b1)];
      stop = clockwise ? node_id_t'(stop + 1'b1) : node_id_t'(stop - 1'b1);
    end
    cycles += (hops - 1) * (has_data ? IDLE_PASS_DATA_CYCLES : IDLE_PASS_CYCLES);
    return cycles;
  endfunction

  // Forget every message of an earlier epoch
  function automatic void start_epoch(epoch_t next_epoch);
    clear_statistics();
    in_flight.delete();
    for (int s = 0; s < NUM_NODES; s++) begin
      for (int d = 0; d < NUM_NODES; d++) begin
        for (int c = 0; c < NUM_CLASSES; c++) order_q[s][d][c].delete();
      end
    end
    current_epoch = next_epoch;
  endfunction

  function automatic void record_injection(int port, msg_hdr_t hdr, line_data_t data);
    msg_record_t record;
    msg_id_t     id = hdr.addr;
    if (id_fields(id).epoch != current_epoch) return;
    if (in_flight.exists(id)) begin
      report_error($sformatf("testbench injected %s twice", id_text(id)));
      return;
    end
    record.hdr = hdr;
    record.data = data;
    record.msg_class = msg_class_e'(port);
    record.inject_cycle = cycle;
    in_flight[id] = record;
    order_q[hdr.src_node][hdr.dst_node][port].push_back(id);
    injected[port]++;
  endfunction

  function automatic void check_ejection(int node, int port, msg_hdr_t hdr, line_data_t data);
    msg_record_t record;
    msg_id_t     id = hdr.addr;
    string       name = id_text(hdr.addr);
    int          position;
    longint      latency;
    if (id_fields(id).epoch != current_epoch) begin
      ignored_old++;
      report_error($sformatf("node %0d class %0d ejected %s from before the reset", node, port, name
                   ));
      return;
    end
    if (!in_flight.exists(id)) begin
      report_error($sformatf("node %0d class %0d ejected unknown or duplicate %s", node, port, name
                   ));
      return;
    end
    record = in_flight[id];

    // Destination and class
    if (int'(record.hdr.dst_node) != node)
      report_error($sformatf("%s for node %0d ejected at node %0d", name, record.hdr.dst_node, node
                   ));
    if (int'(record.msg_class) != port)
      report_error($sformatf(
                   "%s of class %0d ejected on the class %0d port", name, record.msg_class, port));

    // Order per source, destination and class
    position = -1;
    foreach (order_q[record.hdr.src_node][record.hdr.dst_node][record.msg_class][i]) begin
      if (order_q[record.hdr.src_node][record.hdr.dst_node][record.msg_class][i] == id) begin
        position = i;
        break;
      end
    end
    if (position > 0)
      report_error($sformatf(
                   "%s to node %0d overtook %0d earlier messages of its class",
                   name,
                   record.hdr.dst_node,
                   position
                   ));
    if (position >= 0)
      order_q[record.hdr.src_node][record.hdr.dst_node][record.msg_class].delete(position);

    // Header and line
    if (hdr != record.hdr)
      report_error($sformatf("%s header changed: sent %h, ejected %h", name, record.hdr, hdr));
    if (record.hdr.has_data && (data != record.data))
      report_error($sformatf("%s line changed: sent %h, ejected %h", name, record.data, data));

    latency = cycle - record.inject_cycle;
    if (latency_check) begin
      int expected;
      expected = idle_latency(record.hdr.src_node, record.hdr.dst_node, record.hdr.has_data);
      latency_checked++;
      if (latency != longint'(expected))
        report_error($sformatf(
                     "%s to node %0d took %0d cycles through idle stops, not %0d",
                     name,
                     record.hdr.dst_node,
                     latency,
                     expected
                     ));
    end
    delivered[port]++;
    latency_sum[port] += latency;
    if (latency > latency_max[port]) latency_max[port] = latency;
    in_flight.delete(id);
  endfunction

  // Oldest message of each queue against the watchdog
  function automatic void check_ages();
    for (int s = 0; s < NUM_NODES; s++) begin
      for (int d = 0; d < NUM_NODES; d++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          msg_id_t id;
          longint  start;
          string   name;
          if (order_q[s][d][c].size() == 0) continue;
          id = order_q[s][d][c][0];
          start = in_flight[id].inject_cycle;
          if (age_from > start) start = age_from;
          if (!watchdog_reported && (cycle - start > longint'(WATCHDOG_CYCLES))) begin
            watchdog_reported = 1'b1;
            name = id_text(id);
            report_error($sformatf(
                         "%s to node %0d not delivered after %0d cycles", name, d, WATCHDOG_CYCLES
                         ));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!checks_on) begin
      clear_statistics();
      epoch_seen <= epoch;
      current_epoch = epoch;
      draining_seen <= 1'b0;
      watchdog_reported <= 1'b0;
      for (int n = 0; n < NUM_NODES; n++) begin
        links_up_seen[n] <= 1'b0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          waiting[n][c] <= 1'b0;
          starve_reported[n][c] <= 1'b0;
        end
      end
    end else begin
      if (epoch != epoch_seen) start_epoch(epoch);
      epoch_seen <= epoch;

      // Start of the draining window and of each stop's links
      if (draining && !draining_seen) draining_since <= cycle;
      draining_seen <= draining;
      for (int n = 0; n < NUM_NODES; n++) begin
        if (links_ready[n] && !links_up_seen[n]) links_up_since[n] <= cycle;
        links_up_seen[n] <= links_ready[n];
      end

      for (int n = 0; n < NUM_NODES; n++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint start;
          int     wait_cycles;
          string  name;

          // Injections
          if (inject_valid[n][c] && inject_ready[n][c] && !stop_rst[n])
            record_injection(c, inject_hdr[n][c], inject_data[n][c]);

          // Ejections
          if (eject_valid[n][c] && eject_ready[n][c] && !stop_rst[n])
            check_ejection(n, c, eject_hdr[n][c], eject_data[n][c]);

          // Injection wait, counted from valid, draining and link start-up
          if (!inject_valid[n][c] || stop_rst[n]) begin
            waiting[n][c] <= 1'b0;
          end else begin
            if (!waiting[n][c] || (waiting_id[n][c] != inject_hdr[n][c].addr)) begin
              waiting_since[n][c] <= cycle;
              waiting_id[n][c] <= inject_hdr[n][c].addr;
              starve_reported[n][c] <= 1'b0;
              start = cycle;
            end else begin
              start = waiting_since[n][c];
            end
            waiting[n][c] <= !inject_ready[n][c];
            if (draining_seen && (draining_since > start)) start = draining_since;
            if (links_up_seen[n] && (links_up_since[n] > start)) start = links_up_since[n];
            wait_cycles = int'(cycle - start);
            if (draining && draining_seen && links_up_seen[n]) begin
              if (inject_ready[n][c] && (wait_cycles > wait_max[c])) wait_max[c] = wait_cycles;
              if (!inject_ready[n][c] && (wait_cycles > starve_bound) && !starve_reported[n][c])
              begin
                starve_reported[n][c] <= 1'b1;
                name = id_text(inject_hdr[n][c].addr);
                report_error($sformatf(
                             "node %0d class %0d: %s waited over %0d cycles for ready",
                             n,
                             c,
                             name,
                             starve_bound
                             ));
              end
            end
          end
        end
      end

      if (watchdog_on && (cycle % 64 == 0)) check_ages();
    end
  end

endmodule
