// Port drivers, monitors and the cycle step

function automatic longint pipe_due(message_c pipe[$], int delay_max);
  longint due;
  due = cycle + 1 + $urandom_range(delay_max, 0);
  if (pipe.size() > 0 && pipe[pipe.size()-1].due > due) due = pipe[pipe.size()-1].due;
  return due;
endfunction

// ---------------------------------------------------------------------
// Transfers at the home's ports

function automatic void take_request();
  /*verilator no_inline_task*/
  message_c m;
  request_c r;
  int node;
  m = req_current;
  req_current = null;
  if (m.raw) return;
  r = m.request;
  if (release_check && r == reset_request) begin
    int offset;
    offset = int'(cycle - release_cycle);
    release_check = 0;
    if (offset != open_cycle)
      fail($sformatf(
           "request offered through reset taken at edge %0d after reset, expected %0d",
           offset,
           open_cycle
           ));
    else note($sformatf("request offered through reset taken at edge %0d after reset", offset));
  end
  node = r.agent % NUM_NODES;
  r.sent = cycle;
  r.in_home = 1;
  if (!requests_at_home.exists(r.line)) requests_at_home[r.line] = 0;
  requests_at_home[r.line]++;
  if (m.hdr.victim0.valid) take_victim(node, m.hdr.victim0.addr);
  if (m.hdr.victim1.valid) take_victim(node, m.hdr.victim1.addr);
endfunction

// A victim address for a line with activity at the home may be ignored
function automatic void take_victim(int node, line_addr_t line);
  /*verilator no_inline_task*/
  bit busy;
  busy = (requests_at_home.exists(line) && requests_at_home[line] > 0) ||
      (wb_on_way.exists(line) && wb_on_way[line] > 0);
  if (lines.exists(line)) begin
    foreach (lines[line].groups[i]) if (!lines[line].groups[i].consumed) busy = 1;
  end
  if (busy) stat_victims_busy++;
  model_victim_received(node, line);
endfunction

function automatic void take_response();
  /*verilator no_inline_task*/
  message_c m;
  int node;
  m = rsp_current;
  rsp_current = null;
  node = int'(m.hdr.src_node);
  if (m.raw) return;
  if (m.hdr.msg_type == MSG_WB) begin
    stat_wbs++;
    wb_received[node]++;
    if (m.hdr.wb_count != wb_received[node])
      fail($sformatf(
           "testbench sent WB number %0d from node %0d, expected %0d",
           m.hdr.wb_count,
           node,
           wb_received[node]
           ));
    if (wb_on_way.exists(m.hdr.addr) && wb_on_way[m.hdr.addr] > 0) wb_on_way[m.hdr.addr]--;
    model_wb_received(node, m.hdr.addr);
  end else if (m.hdr.msg_type == MSG_SNP_RSP) begin
    model_snoop_response(node, m.hdr);
  end
endfunction

function automatic void take_snoop();
  /*verilator no_inline_task*/
  message_c m;
  int node;
  m = new();
  m.hdr = port.snp_hdr;
  node = int'(port.snp_hdr.dst_node);
  if (port.snp_data != '0) fail("snoop with nonzero data");
  model_snoop(m.hdr);
  if (!RING_EN && node != int'(home)) return;
  m.due = pipe_due(snoop_pipe[node], snoop_delay_max);
  snoop_pipe[node].push_back(m);
endfunction

// The model sees an answer when it is loaded into rsp_out, because the line is free from then
function automatic void answer_appears();
  /*verilator no_inline_task*/
  request_c r;
  int agent;
  msg_hdr_t h;
  h = port.out_hdr;
  agent = agent_index(h.requester);
  r = by_txn[agent][h.txn];
  if (h.msg_type == MSG_SNP_RSP || h.msg_type == MSG_WB || msg_class(h.msg_type) != CLASS_RSP) begin
    fail($sformatf("%s sent on the response output", type_name(h.msg_type)));
    return;
  end
  if (r == null || !r.in_home) begin
    fail($sformatf(
         "%s for line %h to %s txn %0d, which has no request at the home",
         type_name(
             h.msg_type
         ),
         h.addr,
         agent_name(
             agent
         ),
         h.txn
         ));
    return;
  end
  check_answer_header(r, h);
  if (!h.has_data && port.out_data != '0)
    fail($sformatf("%s with nonzero data", type_name(h.msg_type)));
  r.in_home = 0;
  requests_at_home[r.line]--;
  r.result = msg_type_e'(h.msg_type);
  r.result_state = h.state;
  r.result_error = h.error;
  r.result_data = port.out_data;
  r.result_poison = h.poison;
  if (h.msg_type == MSG_RETRY) begin
    model_retry(r, h);
  end else if (r.expect_error) begin
    if (h.msg_type != MSG_COMP || !h.error)
      fail($sformatf(
           "illegal %s from %s answered %s error %0b, expected Comp with error",
           type_name(
               r.op
           ),
           agent_name(
               agent
           ),
           type_name(
               h.msg_type
           ),
           h.error
           ));
  end else begin
    if (h.msg_type == MSG_COMP && h.error)
      fail($sformatf(
           "%s from %s for line %h completed with error", type_name(r.op), agent_name(agent), r.line
           ));
    model_grant(r, h, port.out_data, rsp_out_first);
  end
  rsp_out_request = r;
endfunction

// The requester sees it once it is taken
function automatic void answer_taken();
  /*verilator no_inline_task*/
  message_c m;
  int agent;
  if (rsp_out_request == null) return;
  agent = rsp_out_request.agent;
  m = new();
  m.hdr = port.out_hdr;
  m.data = port.out_data;
  m.request = rsp_out_request;
  m.due = pipe_due(answer_pipe[agent], answer_delay_max);
  answer_pipe[agent].push_back(m);
  rsp_out_request = null;
endfunction

function automatic void deliver_pipes();
  /*verilator no_inline_task*/
  for (int node = 0; node < NUM_NODES; node++) begin
    while (snoop_pipe[node].size() > 0 && snoop_pipe[node][0].due <= cycle)
    deliver_snoop(node, snoop_pipe[node].pop_front().hdr);
  end
  for (int agent = 0; agent < AGENTS; agent++) begin
    while (answer_pipe[agent].size() > 0 && answer_pipe[agent][0].due <= cycle)
    deliver_answer(agent, answer_pipe[agent].pop_front());
  end
endfunction

// ---------------------------------------------------------------------
// Backpressure in three phases: random stalls, fill every buffer, drain at full rate


function automatic void set_phase(int next);
  /*verilator no_inline_task*/
  phase = next;
  phase_start = cycle;
  phase_stall = 0;
  phase_runs[next]++;
  case (next)
    PHASE_RANDOM: begin
      out_ready_pct = 60;
      in_valid_pct = 70;
      u_memory.ready_pct = 60;
      u_memory.latency_min = 4;
      u_memory.latency_max = 40;
      u_memory.hold_responses = 0;
    end
    PHASE_FILL: begin
      out_ready_pct = 0;
      in_valid_pct = 100;
      u_memory.ready_pct = 0;
      u_memory.hold_responses = 1;
    end
    PHASE_DRAIN: begin
      out_ready_pct = 100;
      in_valid_pct = 100;
      u_memory.ready_pct = 100;
      u_memory.latency_min = 1;
      u_memory.latency_max = 2;
      u_memory.hold_responses = 0;
    end
    default: begin
      out_ready_pct = 100;
      in_valid_pct = 100;
      u_memory.ready_pct = 100;
      u_memory.latency_min = 2;
      u_memory.latency_max = 6;
      u_memory.hold_responses = 0;
    end
  endcase
  if (phases_enabled) note($sformatf("backpressure phase %0d", next));
endfunction

function automatic void update_phase();
  /*verilator no_inline_task*/
  if (!phases_enabled) return;
  case (phase)
    PHASE_RANDOM: if (cycle - phase_start >= 2000) set_phase(PHASE_FILL);
    PHASE_FILL: begin
      // Full once the request input has refused an offered request for a while, and no response
      // is taken either
      if (port.req_valid && !port.req_ready && !(port.rsp_valid && port.rsp_ready)) phase_stall++;
      else phase_stall = 0;
      if (phase_stall >= 64 || cycle - phase_start >= 3000) begin
        if (phase_stall < 64) fill_timeouts++;
        note($sformatf(
             "inputs held off for %0d cycles after %0d cycles of fill",
             phase_stall,
             cycle - phase_start
             ));
        set_phase(PHASE_DRAIN);
      end
    end
    PHASE_DRAIN: if (cycle - phase_start >= 1500) set_phase(PHASE_RANDOM);
    default: set_phase(PHASE_RANDOM);
  endcase
endfunction

// ---------------------------------------------------------------------
// Next values on the home's inputs and output readies

function automatic void drive();
  if (req_current == null && chance(in_valid_pct)) begin
    int candidates[$];
    for (int agent = 0; agent < AGENTS; agent++)
    if (!req_hold[agent] && req_queue[agent].size() > 0) candidates.push_back(agent);
    if (candidates.size() > 0)
      req_current = req_queue[candidates[$urandom_range(candidates.size()-1, 0)]].pop_front();
  end
  if (rsp_current == null && chance(in_valid_pct)) begin
    int candidates[$];
    for (int node = 0; node < NUM_NODES; node++)
    if (!rsp_hold[node] && rsp_queue[node].size() > 0) candidates.push_back(node);
    if (raw_rsp_queue.size() > 0) candidates.push_back(NUM_NODES);
    if (candidates.size() > 0) begin
      int pick;
      pick = candidates[$urandom_range(candidates.size()-1, 0)];
      rsp_current = (pick == NUM_NODES) ? raw_rsp_queue.pop_front() : rsp_queue[pick].pop_front();
    end
  end
  req_in.valid <= (req_current != null);
  req_in.hdr <= (req_current != null) ? req_current.hdr : '0;
  req_in.data <= (req_current != null) ? req_current.data : '0;
  rsp_in.valid <= (rsp_current != null);
  rsp_in.hdr <= (rsp_current != null) ? rsp_current.hdr : '0;
  rsp_in.data <= (rsp_current != null) ? rsp_current.data : '0;
  snp_out.ready <= chance(out_ready_pct);
  rsp_out.ready <= chance(out_ready_pct);
endfunction

// ---------------------------------------------------------------------
// Output checks that hold every cycle

function automatic void check_outputs();
  /*verilator no_inline_task*/
  if (rsp_out_pending) begin
    if (!port.out_valid) fail("rsp_out valid dropped before ready");
    else if (port.out_hdr != rsp_out_last_hdr || port.out_data != rsp_out_last_data)
      fail("rsp_out message changed before ready");
  end
  if (snp_out_pending) begin
    if (!port.snp_valid) fail("snp_out valid dropped before ready");
    else if (port.snp_hdr != snp_out_last_hdr) fail("snp_out message changed before ready");
  end
  rsp_out_new = port.out_valid && !rsp_out_pending;
  if (rsp_out_new) rsp_out_first = cycle;
  rsp_out_pending   = port.out_valid && !port.out_ready;
  rsp_out_last_hdr  = port.out_hdr;
  rsp_out_last_data = port.out_data;
  snp_out_pending   = port.snp_valid && !port.snp_ready;
  snp_out_last_hdr  = port.snp_hdr;
endfunction

// Watchdogs and checks run now and then
function automatic void periodic_checks();
  /*verilator no_inline_task*/
  if (cycle - last_progress > 5000) begin
    fail("no transfer at any home port for 5000 cycles with work outstanding");
    last_progress = cycle;
  end
  if (cycle % 256 != 0) return;
  foreach (lines[line]) check_line_owners(line);
  for (int agent = 0; agent < AGENTS; agent++) begin
    foreach (tracker[agent][addr]) begin
      if (cycle - tracker[agent][addr].issued > 40000 && !tracker[agent][addr].raw) begin
        fail($sformatf(
             "%s %s line %h not answered after %0d cycles (%0d retries)",
             agent_name(
                 agent
             ),
             type_name(
                 tracker[agent][addr].op
             ),
             addr,
             cycle - tracker[agent][addr].issued,
             tracker[agent][addr].retries
             ));
        tracker[agent][addr].issued = cycle;
      end
    end
    if (unreserved_since[agent] != 0 && cycle - unreserved_since[agent] > 4000) begin
      fail($sformatf("%s retried at the limit without a reservation", agent_name(agent)));
      unreserved_since[agent] = 0;
    end
  end
  check_expected_errors(0);
endfunction

function automatic bit work_outstanding();
  /*verilator no_inline_task*/
  if (req_current != null || rsp_current != null || raw_rsp_queue.size() > 0) return 1;
  for (int agent = 0; agent < AGENTS; agent++) begin
    if (outstanding[agent] > 0 || req_queue[agent].size() > 0 || answer_pipe[agent].size() > 0)
      return 1;
  end
  for (int node = 0; node < NUM_NODES; node++) begin
    if (rsp_queue[node].size() > 0 || snoop_pipe[node].size() > 0 || wb_buffer[node].size() > 0 ||
          held_snoops[node].size() > 0)
      return 1;
  end
  return 0;
endfunction

// Print every transfer at the home's ports
function automatic void trace_ports();
  if (port.req_valid && port.req_ready)
    $display(
        "[%0d] req_in %s %s txn %0d line %h retry %0d%s",
        cycle,
        type_name(
            req_in.hdr.msg_type
        ),
        agent_name(
            agent_index(req_in.hdr.requester)
        ),
        req_in.hdr.txn,
        req_in.hdr.addr,
        req_in.hdr.retry_count,
        req_in.hdr.reserved ? " reserved" : ""
    );
  if (port.rsp_valid && port.rsp_ready)
    $display(
        "[%0d] rsp_in %s node %0d line %h state %s data %0b count %0d",
        cycle,
        type_name(
            rsp_in.hdr.msg_type
        ),
        rsp_in.hdr.src_node,
        rsp_in.hdr.addr,
        state_name(
            rsp_in.hdr.state
        ),
        rsp_in.hdr.has_data,
        rsp_in.hdr.wb_count
    );
  if (port.snp_valid && port.snp_ready)
    $display(
        "[%0d] snp_out %s node %0d line %h home_txn %0d",
        cycle,
        type_name(
            port.snp_hdr.msg_type
        ),
        port.snp_hdr.dst_node,
        port.snp_hdr.addr,
        port.snp_hdr.home_txn
    );
  if (port.out_valid && port.out_ready)
    $display(
        "[%0d] rsp_out %s %s %s txn %0d line %h%s%s",
        cycle,
        type_name(
            port.out_hdr.msg_type
        ),
        state_name(
            port.out_hdr.state
        ),
        agent_name(
            agent_index(port.out_hdr.requester)
        ),
        port.out_hdr.txn,
        port.out_hdr.addr,
        port.out_hdr.reserved ? " reserved" : "",
        port.out_hdr.error ? " error" : ""
    );
  if (port.read_valid && port.read_ready)
    $display("[%0d] mem read id %0d line %h", cycle, port.read_id, port.read_addr);
  if (port.read_data_valid)
    $display("[%0d] mem data id %0d error %0b", cycle, port.read_data_id, port.read_data_error);
  if (port.write_valid && port.write_ready)
    $display("[%0d] mem write line %h mask %h", cycle, port.write_addr, port.write_mask);
endfunction

// ---------------------------------------------------------------------
// One clock edge

function automatic void step();
  /*verilator no_inline_task*/
  bit req_fire;
  bit rsp_fire;
  bit snp_fire;
  bit out_fire;
  req_fire = port.req_valid && port.req_ready;
  rsp_fire = port.rsp_valid && port.rsp_ready;
  snp_fire = port.snp_valid && port.snp_ready;
  out_fire = port.out_valid && port.out_ready;

  if (port.home_err.valid) error_report("home", port.home_err);
  if (port.mem_err.valid) error_report("memory port", port.mem_err);

  if (trace) trace_ports();

  // Memory traffic from the home
  if (port.read_data_valid) begin
    if (!mem_read_line.exists(int'(port.read_data_id)))
      fail($sformatf("memory port returned data for ID %0d with no read open", port.read_data_id));
    else begin
      line_c l;
      l = line_of(mem_read_line[int'(port.read_data_id)]);
      if (port.read_data_error) l.read_error_cycle = cycle;
      mem_read_line.delete(int'(port.read_data_id));
    end
  end
  if (port.read_valid && port.read_ready) begin
    if (mem_read_line.exists(int'(port.read_id)))
      fail($sformatf("memory read with ID %0d, which is still open", port.read_id));
    model_mem_read(port.read_addr, int'(port.read_id));
    mem_read_line[int'(port.read_id)] = port.read_addr;
  end
  if (port.write_valid && port.write_ready)
    model_mem_write(port.write_addr, port.write_data, port.write_mask, port.write_poison);

  check_outputs();
  if (rsp_fire) take_response();
  if (req_fire) take_request();
  if (rsp_out_new) answer_appears();
  if (snp_fire) take_snoop();
  if (out_fire) answer_taken();
  if (req_fire || rsp_fire || snp_fire || out_fire || !work_outstanding()) last_progress = cycle;

  deliver_pipes();
  tick_nodes();
  traffic();
  periodic_checks();
  update_phase();
  drive();
endfunction

// Reset: nothing is taken or sent, and inputs stay as the test left them
function automatic void reset_step();
  reset_cycles++;
  if (reset_cycles > 1) begin
    if (port.req_ready || port.rsp_ready) fail("home input ready while in reset");
    if (port.snp_valid || port.out_valid) fail("home output valid while in reset");
    if (port.read_valid || port.write_valid) fail("memory request while in reset");
    if (port.axi_arvalid || port.axi_awvalid || port.axi_wvalid) fail("AXI request while in reset");
  end
  rsp_out_pending = 0;
  rsp_out_request = null;
  snp_out_pending = 0;
  last_progress   = cycle;
  req_in.valid <= present_in_reset && (req_current != null);
  req_in.hdr <= (req_current != null) ? req_current.hdr : '0;
  req_in.data <= (req_current != null) ? req_current.data : '0;
  rsp_in.valid <= 1'b0;
  snp_out.ready <= 1'b1;
  rsp_out.ready <= 1'b1;
endfunction
