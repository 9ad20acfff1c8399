// Snoop handler and race tests

localparam int SWEEP_TRIALS = 8;
localparam int HOLD_WAIT = 300;
localparam int BACKUP_QUIET = 300;
localparam int SLOW_BACKOFF = 255;
localparam int RACE_TRIALS = 12;
localparam int BACKUP_ATTEMPTS = 2;
localparam int INIT_ROUNDS = 3;
localparam int SNOOP_ANSWER_SLOTS = 4;
localparam int STARVE_CYCLES = 4000;
localparam int FOOTPRINT_TIMES = 4;

// Ring events, each message seen once leaving its source and once arriving at its destination
typedef struct {
  longint unsigned cycle;
  int              node;
  bit              at_input;
  msg_hdr_t        header;
} ring_event_t;

ring_event_t ring_log[$];
bit ring_log_on;
bit snoop_checks_on;
bit point_in_message[4*MAX_NODES];

// Node-level state of every node as the ring shows it, two bits per node
logic [2*MAX_NODES-1:0] node_record[line_addr_t];

// Rows and cases reached, by name
int row_hits[string];

// Lines handed out so far, so every trial starts on a line nobody holds
int fresh_count;

function automatic state_e record_of(line_addr_t addr, int node);
  if (!node_record.exists(addr)) return STATE_I;
  return state_e'(node_record[addr][2*node+:2]);
endfunction

function automatic void set_record(line_addr_t addr, int node, state_e state);
  if (!node_record.exists(addr)) node_record[addr] = '0;
  node_record[addr][2*node+:2] = state;
endfunction

// A grant must find every other node that the ring shows as a holder already snooped
function automatic void check_grant(msg_hdr_t header);
  int home = int'(header.src_node);
  int node = int'(header.dst_node);
  state_e granted = (header.msg_type == MSG_GRANT_E) ? STATE_E : header.state;
  for (int other = 0; other < MAX_NODES; other++) begin
    state_e held;
    if (other == home || other == node) continue;
    held = record_of(header.addr, other);
    if ((granted == STATE_E || granted == STATE_M) && held != STATE_I)
      tb_error($sformatf(
               "line %h: home %0d granted %s to node %0d while node %0d still holds it in %s",
               header.addr,
               home,
               state_name(
                   granted
               ),
               node,
               other,
               state_name(
                   held
               )
               ));
    else if (granted == STATE_S && (held == STATE_E || held == STATE_M))
      tb_error($sformatf(
               "line %h: home %0d granted S to node %0d while node %0d still owns it in %s",
               header.addr,
               home,
               node,
               other,
               state_name(
                   held
               )
               ));
  end
  set_record(header.addr, node, granted);
endfunction

// Follow node states from messages leaving their source
function automatic void update_record(msg_hdr_t header);
  int source = int'(header.src_node);
  case (header.msg_type)
    MSG_DATA, MSG_GRANT_E: if (!header.requester.io) check_grant(header);
    MSG_SNP_RSP: set_record(header.addr, source, header.state);
    MSG_WB: set_record(header.addr, source, STATE_I);
    MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE: begin
      if (header.victim0.valid) set_record(header.victim0.addr, source, STATE_I);
      if (header.victim1.valid) set_record(header.victim1.addr, source, STATE_I);
    end
    default: ;
  endcase
endfunction

function automatic void take_ring_event(int node, bit at_input, msg_hdr_t header);
  if (ring_log_on)
    ring_log.push_back('{cycle: cycle, node: node, at_input: at_input, header: header});
  if (!at_input && snoop_checks_on) update_record(header);
endfunction

function automatic void watch_point(int point, int node, bit at_input, link_bundle_t bundle,
                                    bit in_reset);
  msg_hdr_t header;
  if (in_reset) begin
    point_in_message[point] = 0;
    return;
  end
  if (bundle.valid !== 1'b1) return;
  if (!point_in_message[point]) begin
    header = msg_hdr_t'(bundle.flit[HDR_BITS-1:0]);
    if (at_input ? int'(header.dst_node) == node : int'(header.src_node) == node)
      take_ring_event(node, at_input, header);
  end
  point_in_message[point] = !bundle.last;
endfunction

always @(posedge clk) begin
  if (RING_EN && NODES == MAX_NODES) begin
    for (int n = 0; n < NODES; n++) begin
      watch_point(4 * n, n, 0, east_out[n], node_rst[n]);
      watch_point(4 * n + 1, n, 0, west_out[n], node_rst[n]);
      watch_point(4 * n + 2, n, 1, east_in[n], node_rst[n]);
      watch_point(4 * n + 3, n, 1, west_in[n], node_rst[n]);
    end
  end
  if (node_rst != '0) node_record.delete();
end

// Counts kept by the bound checkers, for cases that the ports show only in part
logic [31:0] unsent_takes[NODES];
logic [31:0] responder_answers[NODES];

for (genvar n = 0; n < NODES; n++) begin : checker_counts
  assign unsent_takes[n] = nodes[n].dut.u_wb_buffer.u_sp_wb_buffer_checker.unsent_takes;
  assign responder_answers[n] =
      nodes[n].dut.u_snoop_responder.u_sp_snoop_responder_checker.own_answers;
end

// Writeback buffer fill and filter evictions, from the bound checkers
int wb_held[NODES];
int filter_evictions[NODES];

for (genvar n = 0; n < NODES; n++) begin : fill_probe
  assign wb_held[n] = int'(nodes[n].dut.u_wb_buffer.u_sp_wb_buffer_checker.held_count);

  if (RING_EN) begin : filter
    always @(posedge clk) begin
      if (node_rst[n]) filter_evictions[n] = 0;
      else if (nodes[n].dut.u_home.u_sp_home_agent_checker.evict_valid === 1'b1)
        filter_evictions[n]++;
    end
  end
end

// Snoop answers inside one watched bank, taken from the bank checker. A decide-stage answer joins
// the list, an answer taken on the bank's output leaves it. Answers that enter any other way are
// not listed, so the list never holds more than the bank does.
int answer_watch_node = -1;
int answer_watch_bank;
line_addr_t answer_watch_line;
line_addr_t answers_inside[$];
bit watch_working;
bit watch_active;
bit watch_finished;
bit watch_left;
bit watch_reached;
int watch_most_others;

function automatic void watch_answers(bit worker, bit lookup, bit answer, bit work,
                                      line_addr_t decide_addr, bit out_valid, bit out_ready,
                                      line_addr_t out_addr);
  int others = 0;
  if (lookup && work && decide_addr == answer_watch_line) watch_working = 1;
  if (watch_working && worker) watch_active = 1;
  if (watch_active && !worker) watch_finished = 1;

  // Count the other answers held beside the worker's, while the output is blocked
  foreach (answers_inside[i]) if (answers_inside[i] != answer_watch_line) others++;
  if (watch_finished && !watch_left && out_valid && !out_ready) begin
    if (others > watch_most_others) watch_most_others = others;
    if (others >= SNOOP_ANSWER_SLOTS - 1) watch_reached = 1;
  end

  if (lookup && answer) answers_inside.push_back(decide_addr);
  if (out_valid && out_ready) begin
    if (watch_finished && out_addr == answer_watch_line) watch_left = 1;
    foreach (answers_inside[i]) begin
      if (answers_inside[i] == out_addr) begin
        answers_inside.delete(i);
        break;
      end
    end
  end
endfunction

for (genvar n = 0; n < NODES; n++) begin : answer_probe
  for (genvar b = 0; b < MAX_BANKS; b++) begin : bank
    if (b < cfg_banks(SIZE)) begin : used
      always @(posedge clk) begin
        if (answer_watch_node == n && answer_watch_bank == b && !node_rst[n])
          watch_answers(
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_worker_active === 1'b1,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_lookup === 1'b1,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_outcome ==
                  sp_bank_pkg::SNOOP_ANSWER,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_outcome ==
                  sp_bank_pkg::SNOOP_WORK,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_decide_addr,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_rsp_valid === 1'b1,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_rsp_ready === 1'b1,
              nodes[n].dut.g_bank[b].u_bank.u_sp_bank_checker.snoop_rsp_addr);
      end
    end
  end
end

// Node trios for directed rows: home, snooped node and requester, with the fourth node left over
int trio_home[6] = '{2, 0, 1, 3, 0, 1};
int trio_node[6] = '{1, 3, 0, 2, 2, 3};
int trio_requester[6] = '{3, 1, 2, 0, 1, 2};

// Two trios with the home one hop from both nodes and one with the snooped node two hops away
int row_trios[3] = '{0, 1, 4};

typedef enum int {
  SETUP_E_CLEAN,
  SETUP_E_DIRTY,
  SETUP_M_ARRAY,
  SETUP_M_CORE,
  SETUP_S
} setup_e;

// Responses held in each node's input buffers, counted on the links as messages that arrived
// less the slots returned for them. Node n has its west input at 2 * n and its east at 2 * n + 1.
int rsp_held[2*MAX_NODES];
longint unsigned rsp_freed_cycle[2*MAX_NODES];

function automatic void count_held(int buffer, link_bundle_t arriving, link_bundle_t returning,
                                   bit in_reset);
  if (in_reset) return;
  if (arriving.valid === 1'b1 && arriving.last === 1'b1 && arriving.flit_class == CLASS_RSP)
    rsp_held[buffer]++;
  if (returning.credit[CLASS_RSP] === 1'b1) begin
    rsp_held[buffer]--;
    rsp_freed_cycle[buffer] = cycle;
  end
endfunction

always @(posedge clk) begin
  if (RING_EN && NODES == MAX_NODES) begin
    for (int n = 0; n < NODES; n++) begin
      count_held(2 * n, west_in[n], west_out[n], node_rst[n]);
      count_held(2 * n + 1, east_in[n], east_out[n], node_rst[n]);
    end
  end
end

// How a footprint phase has a node hold a line of the set that it fills past the filter's ways
typedef enum int {
  PLACE_CORE_CLEAN,
  PLACE_NODE_CLEAN,
  PLACE_CORE_DIRTY,
  PLACE_NODE_DIRTY
} place_e;

// Overflow entries per filter bank and clean-victim addresses queued per home, from the
// specification
localparam int FILTER_OVERFLOW_ENTRIES = 16;
localparam int VICTIM_QUEUE_DEPTH = 4;

// Cycles for the evictions of a refill to finish, and the longest hold of memory writes
localparam int EVICT_SETTLE = 1000;
localparam int HELD_WRITES_LIMIT = 4000;

// Lines of the overfilled set, with the nodes given each line and the lines that a flush left
// stale at their home
logic [MAX_NODES-1:0] overfill_placed[line_addr_t];
bit overfill_stale[line_addr_t];

// SnpInv for those lines during a refill: nodes snooped, nodes that answered I, answers with data
logic [MAX_NODES-1:0] overfill_snooped[line_addr_t];
logic [MAX_NODES-1:0] overfill_answered[line_addr_t];
logic [MAX_NODES-1:0] overfill_dirty[line_addr_t];

class sp_top_snoop_tests extends sp_top_io_tests;
  static function automatic void hit(string row);
    if (!row_hits.exists(row)) row_hits[row] = 0;
    row_hits[row]++;
  endfunction

  static function automatic int hits_of(string row);
    return row_hits.exists(row) ? row_hits[row] : 0;
  endfunction

  static function automatic void report_rows();
    int skipped = 0;
    for (int slot = 0; slot < CORE_SLOTS; slot++) skipped += commands_skipped[slot];
    $display("[%0d] rows and cases reached, %0d directed commands skipped after a race:", cycle,
             skipped);
    foreach (row_hits[row]) $display("  %s: %0d", row, row_hits[row]);
  endfunction

  // Fail the test for every named row that no trial reached
  static function automatic void require_rows(string rows[$]);
    foreach (rows[i]) begin
      if (hits_of(rows[i]) == 0) tb_error($sformatf("%s was never reached", rows[i]));
    end
  endfunction

  static function automatic void snoop_setup();
    ring_log.delete();
    ring_log_on = 1;
    snoop_checks_on = 1;
    node_record.delete();
    row_hits.delete();
    for (int slot = 0; slot < CORE_SLOTS; slot++) begin
      skip_illegal[slot] = 1;
      commands_skipped[slot] = 0;
      ack_hold[slot] = 0;
      snoops_on_upgrade[slot] = 0;
      snoops_from_wb[slot] = 0;
      snoop_beats_no_credit[slot] = 0;
      snoop_hold[slot] = 0;
      wdata_credit_hold[slot] = 0;
    end
    core_snoop_log.delete();
    core_snoop_log_on = 1;
    for (int n = 0; n < MAX_NODES; n++) begin
      mem_read_hold[n]  = 0;
      mem_write_hold[n] = 0;
    end
  endfunction

  // Line that no earlier trial touched, in the sets below 40, which set_lines never uses
  static function automatic line_addr_t fresh_line(int home);
    line_addr_t line = make_line(
        home, fresh_count % banks, (fresh_count / banks) % 40, 6000 + fresh_count / (banks * 40)
    );
    fresh_count++;
    return line;
  endfunction

  // Lines that share one cache set of every node, with a set never used by fresh_line
  static function automatic void set_lines(int home, int set_free, int count, int tag_base,
                                           ref line_addr_t lines[$]);
    lines.delete();
    for (int k = 0; k < count; k++)
    lines.push_back(make_line(home, 1 % banks, set_free, tag_base + k));
  endfunction

  // Index of the first event at or after a cycle, found by halving since the log is in cycle order
  static function automatic int first_at(longint unsigned after);
    int low = 0;
    int high = ring_log.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (ring_log[middle].cycle < after) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Index of the first event after a cycle that matches a line, a type and a node
  static function automatic int find_event(line_addr_t addr, msg_type_e kind, int node,
                                           bit at_input, longint unsigned after);
    for (int i = first_at(after); i < ring_log.size(); i++) begin
      if (ring_log[i].header.addr == addr && ring_log[i].header.msg_type == kind &&
          ring_log[i].node == node && ring_log[i].at_input == at_input)
        return i;
    end
    return -1;
  endfunction

  static function automatic int count_events(line_addr_t addr, msg_type_e kind, int node,
                                             bit at_input, longint unsigned after);
    int count = 0;
    foreach (ring_log[i]) begin
      if (ring_log[i].cycle < after) continue;
      if (ring_log[i].header.addr == addr && ring_log[i].header.msg_type == kind &&
          ring_log[i].node == node && ring_log[i].at_input == at_input)
        count++;
    end
    return count;
  endfunction

  // Wait up to a number of cycles for a ring event, and say whether it came
  static task automatic wait_event(line_addr_t addr, msg_type_e kind, int node, bit at_input,
                                   longint unsigned after, int limit, output bit seen);
    seen = find_event(addr, kind, node, at_input, after) >= 0;
    for (int i = 0; i < limit && !seen; i++) begin
      tick();
      seen = find_event(addr, kind, node, at_input, after) >= 0;
    end
  endtask

  // Node that a message between two opposite nodes passes
  static function automatic int middle_node(int from);
    return (from % 2 == 0) ? (from + 1) % MAX_NODES : (from + MAX_NODES - 1) % MAX_NODES;
  endfunction

  // Newest WB that left a node after a cycle for one of a list of lines, or -1
  static function automatic int newest_wb(int node, line_addr_t lines[$], longint unsigned after);
    for (int i = ring_log.size() - 1; i >= 0 && ring_log[i].cycle >= after; i--) begin
      if (ring_log[i].at_input || ring_log[i].node != node || ring_log[i].header.msg_type != MSG_WB)
        continue;
      foreach (lines[k]) if (lines[k] == ring_log[i].header.addr) return i;
    end
    return -1;
  endfunction

  // Lines of a list that a node's cores were asked to invalidate after a cycle, oldest first
  static function automatic void invalidated_since(
      int node, line_addr_t lines[$], longint unsigned after, ref line_addr_t found[$]);
    bit listed[line_addr_t];
    foreach (lines[k]) listed[lines[k]] = 1;
    foreach (core_snoop_log[i]) begin
      core_snoop_t snoop = core_snoop_log[i];
      if (snoop.cycle < after || snoop.slot / NUM_CORES != node || snoop.op != CORE_SNP_INV)
        continue;
      if (listed.exists(snoop.addr)) found.push_back(snoop.addr);
    end
  endfunction

  static task automatic set_backoff(int node, int cycles);
    import sp_node_regs_pkg::*;
    apb_write(node, SP_NODE_RETRY_OFFSET,
              (SP_NODE_RETRY_RESET & ~SP_NODE_RETRY_BACKOFF_MASK) |
                  (32'(cycles) << SP_NODE_RETRY_BACKOFF_SHIFT));
  endtask

  // The snoop that reached a node after a cycle, and its answer, against one row of the snoop table
  static function automatic void expect_answer(string row, line_addr_t addr, int node,
                                               msg_type_e snoop, state_e state, bit has_data,
                                               longint unsigned since);
    int arrived = find_event(addr, snoop, node, 1, since);
    int answered = find_event(addr, MSG_SNP_RSP, node, 0, since);
    if (arrived < 0) begin
      tb_error($sformatf("%s: no %s for line %h reached node %0d", row, snoop.name(), addr, node));
      return;
    end
    if (answered < 0) begin
      tb_error($sformatf("%s: node %0d never answered the snoop for line %h", row, node, addr));
      return;
    end
    if (ring_log[answered].header.state != state || ring_log[answered].header.has_data != has_data
        ) begin
      tb_error($sformatf(
               "%s: node %0d answered %s for line %h with %s%s, expected %s%s",
               row,
               node,
               snoop.name(),
               addr,
               state_name(
                   ring_log[answered].header.state
               ),
               pick(
                   ring_log[answered].header.has_data, " and data", ""
               ),
               state_name(
                   state
               ),
               pick(
                   has_data, " and data", ""
               )
               ));
      return;
    end
    hit(row);
    $display("[%0d] %s: node %0d answered %s for line %h with SnpRsp %s%s", cycle, row, node,
             snoop.name(), addr, state_name(state), pick(has_data, " and data", ""));
  endfunction

  // Requests and snoops of one line at one node, as the ring shows them
  typedef struct {
    longint unsigned sent;
    msg_type_e       kind;
    bit              answered;
    longint unsigned answer_cycle;
    msg_type_e       answer_kind;
  } request_trace_t;

  typedef struct {
    longint unsigned arrived;
    msg_type_e       kind;
    bit              answered;
    longint unsigned answer_cycle;
    bit              took_copy;
  } snoop_trace_t;

  static request_trace_t request_trace[$];
  static snoop_trace_t   snoop_trace  [$];

  static function automatic void trace_line(line_addr_t addr, int node);
    int open_snoops[$];
    request_trace.delete();
    snoop_trace.delete();
    foreach (ring_log[i]) begin
      ring_event_t event_now = ring_log[i];
      msg_hdr_t header = event_now.header;
      if (header.addr != addr || event_now.node != node) continue;

      // Request leaving the node
      if (!event_now.at_input && header.msg_type inside {MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE})
        request_trace.push_back(request_trace_t
'{
                                    sent: event_now.cycle,
                                    kind: header.msg_type,
                                    answered: 0,
                                    answer_cycle: 0,
                                    answer_kind: MSG_DATA
                                });

      // Answer to the request, which has at most one in flight per line
      if (event_now.at_input && !header.requester.io &&
          header.msg_type inside {MSG_DATA, MSG_GRANT_E, MSG_RETRY, MSG_COMP} &&
          request_trace.size() != 0 && !request_trace[$].answered) begin
        request_trace[$].answered = 1;
        request_trace[$].answer_cycle = event_now.cycle;
        request_trace[$].answer_kind = header.msg_type;
      end

      // Snoop arriving
      if (event_now.at_input && header.msg_type inside {MSG_SNP_SHARED, MSG_SNP_INV}) begin
        snoop_trace.push_back(snoop_trace_t
'{
                                  arrived: event_now.cycle,
                                  kind: header.msg_type,
                                  answered: 0,
                                  answer_cycle: 0,
                                  took_copy: 0
                              });
        open_snoops.push_back(snoop_trace.size() - 1);
      end

      // Answer to the oldest open snoop
      if (!event_now.at_input && header.msg_type == MSG_SNP_RSP && open_snoops.size() != 0) begin
        int s = open_snoops.pop_front();
        snoop_trace[s].answered = 1;
        snoop_trace[s].answer_cycle = event_now.cycle;
        snoop_trace[s].took_copy = snoop_trace[s].kind == MSG_SNP_INV || header.state == STATE_I;
      end
    end
  endfunction

  // Request that had left the node and had no answer at the node yet in a cycle, or -1. An answer
  // that arrives in the same cycle as a snoop may reach the tracker first, so it does not count.
  static function automatic int request_in_flight(longint unsigned at);
    foreach (request_trace[r]) begin
      if (request_trace[r].sent <= at &&
          (!request_trace[r].answered || request_trace[r].answer_cycle > at))
        return r;
    end
    return -1;
  endfunction

  // First Data or GrantE that reached the node for a request after the given one, or 0
  static function automatic longint unsigned later_grant(int request);
    for (int r = request + 1; r < request_trace.size(); r++) begin
      if (request_trace[r].answered && request_trace[r].answer_kind inside {MSG_DATA, MSG_GRANT_E})
        return request_trace[r].answer_cycle;
    end
    return 0;
  endfunction

  // A held snoop is answered after the answer to the request it waited on arrives, and before a
  // later request of the line is granted, because the home keeps the line busy until then. The
  // resend may leave the node ahead of that answer, since the two classes are not ordered inside it.
  static function automatic void check_held(line_addr_t addr, int node, int s, int r);
    snoop_trace_t snoop = snoop_trace[s];
    request_trace_t request = request_trace[r];
    longint unsigned grant = later_grant(r);
    if (!snoop.answered) begin
      tb_error($sformatf(
               "line %h: node %0d never answered the snoop that arrived at cycle %0d",
               addr,
               node,
               snoop.arrived
               ));
      return;
    end
    if (!request.answered || snoop.answer_cycle <= request.answer_cycle) begin
      tb_error($sformatf(
               "line %h: node %0d answered a snoop at cycle %0d while its request was in flight (sent at %0d, answer arrived %s)",
               addr,
               node,
               snoop.answer_cycle,
               request.sent,
               request.answered ? $sformatf(
                   "at %0d", request.answer_cycle
               ) : "never"
               ));
      return;
    end
    if (grant != 0 && snoop.answer_cycle >= grant) begin
      tb_error($sformatf(
               "line %h: node %0d answered its held snoop at cycle %0d, after a later request was granted at %0d",
               addr,
               node,
               snoop.answer_cycle,
               grant
               ));
      return;
    end
    hit("S1 held in Sent");
    if (request.answer_kind == MSG_RETRY) hit("T6 held snoop answered at Retry");
    else if (request.answer_kind != MSG_COMP) hit("snoop reached requester before its fill");
    if (r + 1 < request_trace.size() && request_trace[r+1].sent < snoop.answer_cycle)
      hit("resend left ahead of the held snoop's answer");
  endfunction

  // A snoop that arrived in Backoff and was answered before the resend's answer arrived was not held
  // by the resend, so it was answered in Backoff
  static function automatic void check_backoff(int s);
    snoop_trace_t snoop = snoop_trace[s];
    for (int r = request_trace.size() - 1; r >= 0; r--) begin
      if (request_trace[r].sent > snoop.arrived) continue;
      if (!request_trace[r].answered || request_trace[r].answer_kind != MSG_RETRY ||
          request_trace[r].answer_cycle + 4 >= snoop.arrived)
        return;
      if (r + 1 == request_trace.size() || !request_trace[r+1].answered ||
          snoop.answer_cycle < request_trace[r+1].answer_cycle)
        hit("T10 snoop answered in Backoff");
      return;
    end
  endfunction

  // A snoop that arrived after a retried request first left and was answered before a resend's
  // answer arrived was answered before that resend was made. If it took the copy, the resend
  // asks for data.
  static function automatic void check_resends(line_addr_t addr, int node);
    int first = 0;
    for (int r = 1; r < request_trace.size(); r++) begin
      bit copy_taken = 0;
      if (!request_trace[r-1].answered || request_trace[r-1].answer_kind != MSG_RETRY) begin
        first = r;
        continue;
      end
      if (!request_trace[r].answered) continue;
      foreach (snoop_trace[s]) begin
        if (snoop_trace[s].arrived >= request_trace[first].sent && snoop_trace[s].answered &&
            snoop_trace[s].took_copy && snoop_trace[s].answer_cycle < request_trace[r].answer_cycle)
          copy_taken = 1;
      end
      if (!copy_taken) continue;
      if (request_trace[r].kind == MSG_UPGRADE)
        tb_error($sformatf(
                 "line %h: node %0d resent its Upgrade at cycle %0d after a snoop invalidated its copy",
                 addr,
                 node,
                 request_trace[r].sent
                 ));
      else if (request_trace[r-1].kind == MSG_UPGRADE) hit("T9 Upgrade resent as RdUnique");
    end
  endfunction

  // Sort every snoop of a line at one node by the state of that node's request, from the ring alone
  static function automatic void classify(line_addr_t addr, int node);
    trace_line(addr, node);
    foreach (snoop_trace[s]) begin
      int r = request_in_flight(snoop_trace[s].arrived);
      if (r >= 0) check_held(addr, node, s, r);
      else if (!snoop_trace[s].answered)
        tb_error($sformatf(
                 "line %h: node %0d never answered the snoop that arrived at cycle %0d",
                 addr,
                 node,
                 snoop_trace[s].arrived
                 ));
      else check_backoff(s);
    end
    check_resends(addr, node);
  endfunction

  static function automatic void classify_lines(line_addr_t lines[$]);
    foreach (lines[i]) for (int n = 0; n < NODES; n++) classify(lines[i], n);
  endfunction

  static function automatic int fourth_node(int trio);
    return 6 - trio_home[trio] - trio_node[trio] - trio_requester[trio];
  endfunction

  // Bring a fresh line into a node state at the snooped node, with its cores clean or dirty
  static task automatic setup_line(setup_e setup, int node, int other, line_addr_t line);
    case (setup)
      SETUP_E_CLEAN: issue(node, 1, CMD_RD_SHARED, line);
      SETUP_E_DIRTY: begin
        issue(node, 1, CMD_RD_UNIQUE, line);
        issue(node, 1, CMD_STORE, line);
      end
      SETUP_M_ARRAY: begin
        issue(node, 1, CMD_RD_UNIQUE, line);
        issue(node, 1, CMD_STORE, line);
        issue(node, 1, CMD_WB_DIRTY, line);
      end
      SETUP_M_CORE: begin
        issue(node, 1, CMD_RD_UNIQUE, line);
        issue(node, 1, CMD_STORE, line);
        issue(node, 1, CMD_WB_DIRTY, line);
        wait_idle();
        issue(node, 2, CMD_RD_UNIQUE, line);
        issue(node, 2, CMD_STORE, line);
      end
      default: begin
        issue(node, 1, CMD_RD_SHARED, line);
        wait_idle();
        issue(other, 5, CMD_RD_SHARED, line);
      end
    endcase
    wait_idle();
  endtask

  static function automatic bit core_dirty(int node, line_addr_t line);
    for (int core = 0; core < NUM_CORES; core++)
    if (ref_model.state_of(line, slot_of(node, core)) == STATE_M) return 1;
    return 0;
  endfunction

  static function automatic string setup_row(setup_e setup, bit invalidate, bit dirty_core);
    case (setup)
      SETUP_E_CLEAN, SETUP_E_DIRTY:
      return $sformatf(
          "%s node E, core %s", pick(invalidate, "S7", "S6"), pick(dirty_core, "dirty", "clean")
      );
      SETUP_M_ARRAY, SETUP_M_CORE:
      return $sformatf(
          "%s node M, %s",
          pick(
              invalidate, "S9", "S8"
          ),
          pick(
              setup == SETUP_M_CORE, "core dirty", "array only"
          )
      );
      default: return "S5 node S";
    endcase
  endfunction

  // One row of the snoop table: set the line up, send the request from the requester, check the answer
  static task automatic snoop_row(int trio, setup_e setup, bit invalidate);
    int home = trio_home[trio];
    int node = trio_node[trio];
    int requester = trio_requester[trio];
    int other = fourth_node(trio);
    line_addr_t line = fresh_line(home);
    longint unsigned since;
    bit dirty;
    string row;
    setup_line(setup, node, other, line);
    dirty = core_dirty(node, line) || setup == SETUP_M_ARRAY || setup == SETUP_M_CORE;
    row   = setup_row(setup, invalidate, core_dirty(node, line));
    since = cycle;
    issue(requester, 3, invalidate ? CMD_RD_UNIQUE : CMD_RD_SHARED, line);
    wait_idle();
    expect_answer(row, line, node, invalidate ? MSG_SNP_INV : MSG_SNP_SHARED,
                  invalidate ? STATE_I : STATE_S, dirty, since);
    if (setup == SETUP_S) expect_answer("S5 node S", line, other, MSG_SNP_INV, STATE_I, 0, since);

    // Read it back everywhere it may still be held
    if (invalidate) issue(requester, 3, CMD_STORE, line);
    issue(requester, 3, CMD_LOAD, line);
    wait_idle();
    issue(node, 1, CMD_READ, line);
    issue(node, 2, CMD_READ, line);
    wait_idle();
  endtask

  // Rows S6 and S8, a read from another node snooping an owner with SnpShared
  static task automatic test_snoop_shared_rows();
    start_complex();
    snoop_setup();
    foreach (row_trios[i]) begin
      int trio = row_trios[i];
      $display("[%0d] home %0d, snooped node %0d, requester %0d", cycle, trio_home[trio],
               trio_node[trio], trio_requester[trio]);
      snoop_row(trio, SETUP_E_CLEAN, 0);
      snoop_row(trio, SETUP_E_DIRTY, 0);
      snoop_row(trio, SETUP_M_ARRAY, 0);
      snoop_row(trio, SETUP_M_CORE, 0);
    end
    report_rows();
    require_rows('{"S6 node E, core clean", "S6 node E, core dirty", "S8 node M, array only",
                 "S8 node M, core dirty"});
  endtask

  // Rows S5, S7 and S9, a RdUnique from another node invalidating every holder
  static task automatic test_snoop_inv_rows();
    start_complex();
    snoop_setup();
    foreach (row_trios[i]) begin
      int trio = row_trios[i];
      $display("[%0d] home %0d, snooped node %0d, requester %0d", cycle, trio_home[trio],
               trio_node[trio], trio_requester[trio]);
      snoop_row(trio, SETUP_S, 1);
      snoop_row(trio, SETUP_E_CLEAN, 1);
      snoop_row(trio, SETUP_E_DIRTY, 1);
      snoop_row(trio, SETUP_M_ARRAY, 1);
      snoop_row(trio, SETUP_M_CORE, 1);
    end
    report_rows();
    require_rows('{"S5 node S", "S7 node E, core clean", "S7 node E, core dirty",
                 "S9 node M, array only", "S9 node M, core dirty"});
  endtask

  // Row S2: a clean victim held by a core leaves the cache, and its address is still queued
  static task automatic test_snoop_lost_victim();
    start_complex();
    snoop_setup();
    for (int trio = 0; trio < 2; trio++) begin
      int home = trio_home[trio];
      int node = trio_node[trio];
      int requester = trio_requester[trio];
      line_addr_t lines[$];
      line_addr_t victims[$];
      longint unsigned since;

      // Every line of one set held by a core, one more than the ways
      set_lines(home, 40 + trio, WAYS + 1, 7000 + 100 * trio, lines);
      foreach (lines[k]) begin
        issue(node, k % NUM_CORES, CMD_RD_SHARED, lines[k]);
        wait_idle();
      end

      // The victim is the line whose core was back-invalidated
      foreach (lines[k])
      if (ref_model.state_of(lines[k], slot_of(node, k % NUM_CORES)) == STATE_I)
        victims.push_back(lines[k]);
      if (victims.size() != 1) begin
        tb_error(
            $sformatf(
            "node %0d: %0d lines of a full set left the cores, expected 1", node, victims.size()));
        continue;
      end
      $display("[%0d] node %0d dropped line %h, its address waits for the next request to home %0d",
               cycle, node, victims[0], home);

      since = cycle;
      issue(requester, 6, CMD_RD_UNIQUE, victims[0]);
      issue(requester, 6, CMD_STORE, victims[0]);
      wait_idle();
      expect_answer("S2 node I", victims[0], node, MSG_SNP_INV, STATE_I, 0, since);
      issue(node, 0, CMD_READ, victims[0]);
      wait_idle();
    end
    report_rows();
    require_rows('{"S2 node I"});
  endtask

  // Evict one dirty line of a set at a time, until a miss gets no fill because its victim cannot
  // leave, and list the lines that the cores gave up
  static task automatic evict_until_stalled(int node, line_addr_t lines[$], ref int used,
                                            ref line_addr_t evicted[$]);
    bit stalled = 0;
    while (used < lines.size() && !stalled) begin
      int core = used % NUM_CORES;
      int slot = slot_of(node, core);
      int fills_before = fills_done[slot];
      longint unsigned since = cycle;
      issue(node, core, CMD_RD_UNIQUE, lines[used]);
      issue(node, core, CMD_STORE, lines[used]);
      used++;
      for (int i = 0; i < BACKUP_QUIET && fills_done[slot] == fills_before; i++) tick();
      stalled = fills_done[slot] == fills_before;
      invalidated_since(node, lines, since, evicted);
    end
    $display("[%0d] node %0d: %0d lines used, %0d evicted, %s", cycle, node, used, evicted.size(),
             pick(stalled, "the last miss waits for its victim", "no miss stalled"));
  endtask

  // Row S3: memory writes held at the home until dirty victims stay in the writeback buffer
  static task automatic test_snoop_wb_buffer();
    string row = "S3 writeback buffer entry not sent";
    start_complex();
    snoop_setup();
    for (int attempt = 0; attempt < BACKUP_ATTEMPTS && hits_of(row) == 0; attempt++) begin
      int trio = attempt;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int requester = trio_requester[trio];
      int entries = cfg_wb_entries(SIZE);
      line_addr_t lines[$];
      line_addr_t evicted[$];
      line_addr_t waiting[$];
      int used = WAYS;
      int takes_before;
      longint unsigned since;

      // Fill one set with lines that the cores hold dirty
      set_lines(home, 44 + attempt, 6 * WAYS, 8000 + 200 * attempt, lines);
      for (int k = 0; k < WAYS; k++) begin
        issue(node, k % NUM_CORES, CMD_RD_UNIQUE, lines[k]);
        issue(node, k % NUM_CORES, CMD_STORE, lines[k]);
      end
      wait_idle();
      $display("[%0d] node %0d holds a set of dirty lines, memory writes at home %0d held", cycle,
               node, home);
      mem_write_hold[home] = 1;
      evict_until_stalled(node, lines, used, evicted);

      // Snoop the newest victims whose WB never reached the ring, which wait in the writeback buffer
      for (int k = evicted.size() - 1; k >= 0 && waiting.size() < entries; k--) begin
        if (count_events(evicted[k], MSG_WB, node, 0, 0) == 0) waiting.push_back(evicted[k]);
      end
      $display("[%0d] %0d victims of node %0d have not left it, snooping them from node %0d",
               cycle, waiting.size(), node, requester);
      takes_before = unsent_takes[node];
      since = cycle;
      foreach (waiting[k]) begin
        issue(requester, k, CMD_RD_UNIQUE, waiting[k]);
        issue(requester, k, CMD_STORE, waiting[k]);
      end
      tick(HOLD_WAIT);
      mem_write_hold[home] = 0;
      progress_cycle = cycle;
      wait_idle();
      tick(200);

      // Check that dirty data left once, and count snoop data with no WB ever sent as a take
      foreach (waiting[k]) begin
        int wbs = count_events(waiting[k], MSG_WB, node, 0, 0);
        int answer = find_event(waiting[k], MSG_SNP_RSP, node, 0, since);
        bit data = answer >= 0 && ring_log[answer].header.has_data;
        if (wbs + int'(data) != 1)
          tb_error($sformatf(
                   "line %h: node %0d sent %0d WBs and %0d snoop answers with data",
                   waiting[k],
                   node,
                   wbs,
                   int'(data)
                   ));
        else if (data) begin
          hit(row);
          $display("[%0d] S3: node %0d answered for victim %h with its data and never sent the WB",
                   cycle, node, waiting[k]);
        end
      end
      $display("[%0d] the writeback buffer checker of node %0d counted %0d snoop takes", cycle,
               node, unsent_takes[node] - takes_before);
      if (hits_of(row) != 0 && unsent_takes[node] == takes_before)
        tb_error("snoops answered from unsent WBs, but the writeback buffer counted no take");

      // Read every line back where it went
      foreach (waiting[k]) issue(requester, k, CMD_READ, waiting[k]);
      for (int k = 0; k < used; k++) issue(node, k % NUM_CORES, CMD_READ, lines[k]);
      wait_idle();
    end
    report_rows();
    require_rows('{row});
  endtask

  // Rows S1 and T7 in Fill and T11: the requester's core holds back its fill acknowledgment
  static task automatic held_in_fill(int trio, cmd_kind_e first, bit store, cmd_kind_e second);
    int home = trio_home[trio];
    int node = trio_node[trio];
    int requester = trio_requester[trio];
    int slot = slot_of(node, 4);
    line_addr_t line = fresh_line(home);
    int fills_before = fills_done[slot];
    longint unsigned since;
    int answered;
    bit invalidate = second == CMD_RD_UNIQUE;
    ack_hold[slot] = 1;
    issue(node, 4, first, line);
    if (store) issue(node, 4, CMD_STORE, line);
    for (int i = 0; i < IDLE_TIMEOUT && fills_done[slot] == fills_before; i++) tick();
    tick(10);
    since = cycle;
    issue(requester, 2, second, line);
    tick(HOLD_WAIT);
    if (find_event(line, invalidate ? MSG_SNP_INV : MSG_SNP_SHARED, node, 1, since) < 0)
      tb_error($sformatf("line %h: no snoop reached node %0d while its fill was open", line, node));
    if (find_event(line, MSG_SNP_RSP, node, 0, since) >= 0)
      tb_error($sformatf(
               "line %h: node %0d answered before its core acknowledged the fill", line, node));
    ack_hold[slot] = 0;
    wait_idle();
    answered = find_event(line, MSG_SNP_RSP, node, 0, since);
    if (answered >= 0 && ring_log[answered].cycle > last_ack_cycle[slot]) begin
      hit("S1 and T7 held in Fill");
      hit("T11 answered after the acknowledgment");
      $display("[%0d] node %0d held the snoop for line %h until cycle %0d, then answered %s%s",
               cycle, node, line, ring_log[answered].cycle, state_name(
               ring_log[answered].header.state), pick(ring_log[answered].header.has_data,
                                                      " and data", ""));
    end else begin
      tb_error($sformatf("line %h: node %0d did not answer after the acknowledgment", line, node));
    end
    if (store && answered >= 0 && !ring_log[answered].header.has_data)
      tb_error($sformatf("line %h: node %0d answered without the stored data", line, node));
    if (invalidate) issue(requester, 2, CMD_STORE, line);
    issue(requester, 2, CMD_LOAD, line);
    issue(node, 4, CMD_READ, line);
    wait_idle();
  endtask

  static task automatic test_snoop_held_fill();
    start_complex();
    snoop_setup();
    foreach (row_trios[i]) begin
      int trio = row_trios[i];
      held_in_fill(trio, CMD_RD_SHARED, 0, CMD_RD_UNIQUE);
      held_in_fill(trio, CMD_RD_UNIQUE, 1, CMD_RD_UNIQUE);
      held_in_fill(trio, CMD_RD_UNIQUE, 1, CMD_RD_SHARED);
    end
    report_rows();
    require_rows('{"S1 and T7 held in Fill", "T11 answered after the acknowledgment"});
  endtask

  // First Data, GrantE or Retry that reached a node for a line after a cycle
  static function automatic int first_answer_at(line_addr_t line, int node, longint unsigned after);
    foreach (ring_log[i]) begin
      if (ring_log[i].cycle < after || ring_log[i].header.addr != line || !ring_log[i].at_input ||
          ring_log[i].node != node)
        continue;
      if (ring_log[i].header.msg_type inside {MSG_GRANT_E, MSG_DATA, MSG_RETRY}) return i;
    end
    return -1;
  endfunction

  // Two sharers upgrade one line, the second some cycles after the first
  static task automatic upgrade_pair(int home, int first, int second, int offset, line_addr_t line,
                                     ref int crossed);
    longint unsigned start;
    int first_out;
    int second_out;
    issue(first, 1, CMD_RD_SHARED, line);
    wait_idle();
    issue(second, 6, CMD_RD_SHARED, line);
    wait_idle();
    start = cycle;
    issue(first, 1, CMD_UPGRADE, line);
    issue(first, 1, CMD_STORE, line);
    tick(offset);
    issue(second, 6, CMD_UPGRADE, line);
    issue(second, 6, CMD_STORE, line);
    wait_idle();

    // Both Upgrades on the ring before either was answered
    first_out  = find_event(line, MSG_UPGRADE, first, 0, start);
    second_out = find_event(line, MSG_UPGRADE, second, 0, start);
    if (first_out >= 0 && second_out >= 0) begin
      int first_answer = first_answer_at(line, first, start);
      int second_answer = first_answer_at(line, second, start);
      if (first_answer >= 0 && second_answer >= 0 &&
          ring_log[first_answer].cycle > ring_log[second_out].cycle &&
          ring_log[second_answer].cycle > ring_log[first_out].cycle) begin
        crossed++;
        hit("Upgrades crossing on the ring");
      end
    end
    classify(line, first);
    classify(line, second);
    issue(6 - home - first - second, 0, CMD_READ, line);
    wait_idle();
  endtask

  // Rows S1 in Sent, T6 and T9: Upgrades of one line from two sharers, crossing on the ring
  static task automatic test_snoop_upgrade_cross();
    int crossed = 0;
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < 2 * SWEEP_TRIALS; trial++) begin
      int trio = trial % 4;
      int home = trio_home[trio];
      int offset = (trial / 4) * 5;
      line_addr_t line = fresh_line(home);
      if (trial % 2 == 0)
        upgrade_pair(home, trio_node[trio], trio_requester[trio], offset, line, crossed);
      else upgrade_pair(home, trio_requester[trio], trio_node[trio], offset, line, crossed);
    end
    $display("[%0d] %0d of %0d pairs of Upgrades crossed on the ring", cycle, crossed,
             2 * SWEEP_TRIALS);
    report_rows();
    require_rows('{"Upgrades crossing on the ring", "S1 held in Sent",
                 "T6 held snoop answered at Retry", "T9 Upgrade resent as RdUnique"});
  endtask

  // Row T10: one sharer backs off for the longest backoff while the other sharer's Upgrade snoops it
  static task automatic test_snoop_backoff();
    string row = "T10 snoop answered in Backoff";
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < SWEEP_TRIALS && hits_of(row) < 2; trial++) begin
      int trio = trial % 4;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int sharer = trio_requester[trio];
      int reader = fourth_node(trio);
      line_addr_t line = fresh_line(home);
      longint unsigned start;
      bit retried;
      issue(node, 1, CMD_RD_SHARED, line);
      wait_idle();
      issue(sharer, 6, CMD_RD_SHARED, line);
      wait_idle();
      set_backoff(node, SLOW_BACKOFF);

      // Keep the line busy with a held memory read, so the node's Upgrade is retried
      start = cycle;
      mem_read_hold[home] = 1;
      issue(reader, 3, CMD_RD_SHARED, line);
      tick(30);
      issue(node, 1, CMD_UPGRADE, line);
      issue(node, 1, CMD_STORE, line);
      wait_event(line, MSG_RETRY, node, 1, start, HOLD_WAIT, retried);
      if (!retried) $display("[%0d] node %0d: no Retry for line %h", cycle, node, line);

      // Serve the sharer's Upgrade while the node still backs off
      issue(sharer, 6, CMD_UPGRADE, line);
      issue(sharer, 6, CMD_STORE, line);
      tick(10 + 5 * (trial % 4));
      mem_read_hold[home] = 0;
      wait_idle();
      set_backoff(node, int'(CFG_DEFAULT.retry_backoff));
      classify(line, node);
      classify(line, sharer);
      classify(line, reader);
      issue(reader, 3, CMD_READ, line);
      wait_idle();
    end
    report_rows();
    require_rows('{row});
  endtask

  // Input buffer of a node that takes the messages of one neighbour
  static function automatic int input_buffer(int node, int from);
    return 2 * node + ((from + 1) % MAX_NODES == node ? 0 : 1);
  endfunction

  // Neighbour from which a node takes the messages of another node
  static function automatic int last_hop(int from, int to);
    if ((from + 1) % MAX_NODES == to || (to + 1) % MAX_NODES == from) return from;
    return middle_node(from);
  endfunction

  // A snoop overtakes its requester's Data. The requester is the home of lines that the test line's
  // home holds dirty, and its memory writes are held, so the WBs of those lines stop in the
  // requester's own response input and the Data from the same home waits behind them, while the
  // snoop arrives in its own class.
  static task automatic test_snoop_before_fill();
    string row = "snoop reached requester before its fill";
    int blocked_trials = 0;
    int reached_trials = 0;
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < SWEEP_TRIALS && reached_trials < 2; trial++) begin
      int trio = trial % 6;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int writer = trio_requester[trio];
      int buffer = input_buffer(node, last_hop(home, node));
      int slot = slot_of(node, 0);
      int used = WAYS;
      line_addr_t line = fresh_line(home);
      line_addr_t lines[$];
      longint unsigned start;
      bit blocked = 0;
      bit seen;
      int snoop_in;
      int data_in;
      int answer;

      // Fill one set at the home with dirty lines of the requester's memory
      set_lines(node, 40 + trial, 6 * WAYS, 14000 + 200 * trial, lines);
      for (int k = 0; k < WAYS; k++) begin
        issue(home, k % NUM_CORES, CMD_RD_UNIQUE, lines[k]);
        issue(home, k % NUM_CORES, CMD_STORE, lines[k]);
      end
      wait_idle();
      tick(20);
      rsp_held[buffer] = 0;
      rsp_freed_cycle[buffer] = cycle;
      mem_write_hold[node] = 1;

      // Evict one dirty line at a time until a WB stays in the requester's response input
      while (used < lines.size() && !blocked) begin
        issue(home, used % NUM_CORES, CMD_RD_UNIQUE, lines[used]);
        issue(home, used % NUM_CORES, CMD_STORE, lines[used]);
        used++;
        for (int i = 0; i < BACKUP_QUIET && !blocked; i++) begin
          tick();
          blocked = rsp_held[buffer] > 0 && cycle - rsp_freed_cycle[buffer] > 100;
        end
      end
      $display(
          "[%0d] trial %0d, home %0d, requester %0d, writer %0d: %0d lines used, %0d responses held, %s",
          cycle, trial, home, node, writer, used, rsp_held[buffer], pick(
          blocked, "the requester's response input is stopped",
          "the requester's response input never stopped"));
      if (blocked) blocked_trials++;

      // Read at the requester, then write from the writer once the home has the read
      start = cycle;
      if (blocked) begin
        issue(node, 0, CMD_RD_SHARED, line);
        wait_event(line, MSG_RD_SHARED, home, 1, start, HOLD_WAIT, seen);
        issue(writer, 3, CMD_RD_UNIQUE, line);
        issue(writer, 3, CMD_STORE, line);
        wait_event(line, MSG_SNP_INV, node, 1, start, 4 * HOLD_WAIT, seen);
        $display("[%0d] node %0d: SnpInv for line %h %s, Data %s", cycle, node, line, pick(
                 seen, "arrived", "did not arrive"), pick(find_event(line, MSG_DATA, node, 1, start
                                                          ) >= 0, "arrived", "still on the ring"));
        tick(20);
      end
      mem_write_hold[node] = 0;
      progress_cycle = cycle;
      wait_idle();

      // Check that a snoop ahead of the fill waited for the Data and the fill acknowledgment. The
      // Data enters the requester's input buffer behind the stuck WB, so it is seen on the link before
      // the snoop, and the core's fill tells whether the snoop got in first.
      if (blocked) begin
        snoop_in = find_event(line, MSG_SNP_INV, node, 1, start);
        data_in  = find_event(line, MSG_DATA, node, 1, start);
        answer   = find_event(line, MSG_SNP_RSP, node, 0, start);
        if (snoop_in < 0 || data_in < 0 || answer < 0)
          tb_error($sformatf(
                   "line %h: node %0d is missing its SnpInv, Data or SnpRsp after cycle %0d",
                   line,
                   node,
                   start
                   ));
        else if (ring_log[snoop_in].cycle < last_fill_cycle[slot]) begin
          reached_trials++;
          if (ring_log[answer].cycle <= ring_log[data_in].cycle ||
            ring_log[answer].cycle <= last_ack_cycle[slot] ||
            last_ack_cycle[slot] < ring_log[data_in].cycle)
            tb_error($sformatf(
                     "line %h: node %0d answered the SnpInv at cycle %0d, its Data arrived at %0d and its core acknowledged the fill at %0d",
                     line,
                     node,
                     ring_log[answer].cycle,
                     ring_log[data_in].cycle,
                     last_ack_cycle[slot]
                     ));
          else begin
            hit(row);
            $display(
                "[%0d] node %0d: SnpInv at cycle %0d, Data at %0d, fill at %0d, acknowledgment at %0d, SnpRsp at %0d",
                cycle, node, ring_log[snoop_in].cycle, ring_log[data_in].cycle,
                last_fill_cycle[slot], last_ack_cycle[slot], ring_log[answer].cycle);
          end
        end
        classify(line, node);
        issue(node, 0, CMD_READ, line);
      end

      // Read every line back where it went
      for (int k = 0; k < used; k++) issue(home, k % NUM_CORES, CMD_READ, lines[k]);
      wait_idle();
    end
    $display(
        "[%0d] %0d of the trials stopped the requester's response input, %0d snoops arrived before the fill",
        cycle, blocked_trials, reached_trials);
    report_rows();
    require_rows('{row});
  endtask

  static function automatic int upgrade_core(int way);
    case (way)
      0: return 2;
      1: return 3;
      2: return 4;
      3: return 6;
      default: return 2;
    endcase
  endfunction

  static function automatic int upgrade_snoops(int node);
    int total = 0;
    for (int core = 0; core < NUM_CORES; core++) total += snoops_on_upgrade[slot_of(node, core)];
    return total;
  endfunction

  // A back-invalidation of a victim reaches a core whose Upgrade for that line is in flight
  static task automatic test_snoop_backinv_upgrade();
    int reached = 0;
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < 4; trial++) begin
      int trio = trial % 4;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int other = trio_requester[trio];
      int count_before = upgrade_snoops(node);
      line_addr_t lines[$];
      set_lines(home, 48 + trial, WAYS + 1, 9000 + 100 * trial, lines);

      // Every way of the set shared with another node, the first four held in S by cores 2, 3, 4 and 6
      for (int k = 0; k < WAYS; k++) issue(other, k % NUM_CORES, CMD_RD_SHARED, lines[k]);
      wait_idle();
      for (int k = 0; k < WAYS; k++) begin
        issue(node, upgrade_core(k), CMD_RD_SHARED, lines[k]);
        if (k < 4) wait_idle();
      end
      wait_idle();

      // Upgrade the oldest ways around the miss that picks one of them as its victim
      if (trial % 2 == 1) begin
        issue(node, 5, CMD_RD_SHARED, lines[WAYS]);
        tick(trial);
      end
      for (int k = 0; k < 4; k++) begin
        issue(node, upgrade_core(k), CMD_UPGRADE, lines[k]);
        issue(node, upgrade_core(k), CMD_STORE, lines[k]);
      end
      if (trial % 2 == 0) begin
        tick(trial / 2);
        issue(node, 5, CMD_RD_SHARED, lines[WAYS]);
      end
      wait_idle();
      if (upgrade_snoops(node) > count_before) begin
        reached++;
        hit("back-invalidation meets an Upgrade in flight");
      end
      foreach (lines[k]) issue(other, k % NUM_CORES, CMD_READ, lines[k]);
      wait_idle();
    end
    $display("[%0d] %0d of 4 trials snooped a core with its Upgrade in flight", cycle, reached);
    report_rows();
    require_rows('{"back-invalidation meets an Upgrade in flight"});
  endtask

  // A core writes back a modified line after the snoop for it has reached the core, before answering
  static task automatic test_snoop_core_wb_race();
    string row = "snoop meets a core WbDirty";
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < RACE_TRIALS && hits_of(row) < 4; trial++) begin
      int trio = trial % 6;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int requester = trio_requester[trio];
      int slot = slot_of(node, 7);
      int from_wb_before = snoops_from_wb[slot];
      int seen_before;
      int comps_before;
      line_addr_t line = fresh_line(home);
      issue(node, 7, CMD_RD_UNIQUE, line);
      issue(node, 7, CMD_STORE, line);
      wait_idle();

      // Hold the snoop at the core, send the WbDirty, then answer
      snoop_hold[slot] = 1;
      seen_before = snoops_seen[slot];
      comps_before = wb_comps_done[slot];
      issue(requester, 1, CMD_RD_UNIQUE, line);
      for (int i = 0; i < 4 * HOLD_WAIT && snoops_seen[slot] == seen_before; i++) tick();
      issue(node, 7, CMD_WB_DIRTY, line);
      for (int i = 0; i < HOLD_WAIT && cmd_q[slot].size() != 0; i++) tick();
      tick(2 + 8 * (trial % 4));
      snoop_hold[slot] = 0;
      wait_idle();
      if (snoops_from_wb[slot] > from_wb_before && wb_comps_done[slot] > comps_before) begin
        hit(row);
        $display("[%0d] %s answered the snoop for line %h from its WbDirty, which then completed",
                 cycle, slot_name(slot), line);
      end
      issue(requester, 1, CMD_STORE, line);
      issue(requester, 1, CMD_LOAD, line);
      issue(node, 7, CMD_READ, line);
      wait_idle();
    end
    report_rows();
    require_rows('{row});
  endtask

  // R5: the core's write data credits are spent on writebacks while snoop data must get through
  static task automatic test_snoop_wb_credits();
    string row = "snoop data sent with no write data credit";
    start_complex();
    snoop_setup();
    for (int trial = 0; trial < RACE_TRIALS && hits_of(row) < 4; trial++) begin
      int trio = trial % 6;
      int home = trio_home[trio];
      int node = trio_node[trio];
      int requester = trio_requester[trio];
      int slot = slot_of(node, 6);
      int count_before = snoop_beats_no_credit[slot];
      int wb_before = snoops_from_wb[slot];
      longint unsigned beats_before;
      line_addr_t line = fresh_line(home);
      line_addr_t others[$];
      for (int k = 0; k < 2; k++) others.push_back(fresh_line(trio_node[trio]));
      issue(node, 6, CMD_RD_UNIQUE, line);
      issue(node, 6, CMD_STORE, line);
      foreach (others[k]) begin
        issue(node, 6, CMD_RD_UNIQUE, others[k]);
        issue(node, 6, CMD_STORE, others[k]);
      end
      wait_idle();

      // Spend every credit on two other writebacks and keep the returned ones aside
      wdata_credit_hold[slot] = 1;
      beats_before = wdata_beats[slot];
      foreach (others[k]) issue(node, 6, CMD_WB_DIRTY, others[k]);
      issue(node, 6, CMD_WB_DIRTY, line);
      for (int i = 0; i < HOLD_WAIT; i++) begin
        if (cmd_q[slot].size() == 0 && wdata_beats[slot] - beats_before >= 2 * BEATS_PER_LINE)
          break;
        tick();
      end
      tick(2 * (trial % 4));

      // Snoop the last line, whose WbDirty waits for data at the port
      issue(requester, 1, CMD_RD_UNIQUE, line);
      for (int i = 0; i < 4 * HOLD_WAIT && snoops_from_wb[slot] == wb_before; i++) tick();
      tick(20);
      wdata_credit_hold[slot] = 0;
      wait_idle();
      if (snoop_beats_no_credit[slot] > count_before) begin
        hit(row);
        $display("[%0d] %s sent snoop data for line %h while its WbDirty beats had no credit",
                 cycle, slot_name(slot), line);
      end
      if (snoops_from_wb[slot] > wb_before) hit("snoop meets a core WbDirty");
      issue(requester, 1, CMD_STORE, line);
      issue(requester, 1, CMD_LOAD, line);
      issue(node, 6, CMD_READ, line);
      foreach (others[k]) issue(node, 0, CMD_READ, others[k]);
      wait_idle();
    end
    report_rows();
    require_rows('{row, "snoop meets a core WbDirty"});
  endtask

  // R4: a node reads its dirty victim again while the WB waits on the ring behind held memory writes
  static task automatic test_snoop_wb_overtake();
    string row = "R4 request reaches the home before its WB";
    start_complex();
    snoop_setup();
    for (int attempt = 0; attempt < BACKUP_ATTEMPTS && hits_of(row) == 0; attempt++) begin
      int trio = 4 + attempt;
      int home = trio_home[trio];
      int node = trio_node[trio];
      line_addr_t lines[$];
      line_addr_t victim;
      bit stuck = 0;
      bit seen;
      int used = WAYS;
      int request;
      int writeback;
      longint unsigned since;

      // Fill one set with lines that the cores hold dirty
      set_lines(home, 52 + attempt, 6 * WAYS, 9500 + 200 * attempt, lines);
      for (int k = 0; k < WAYS; k++) begin
        issue(node, k % NUM_CORES, CMD_RD_UNIQUE, lines[k]);
        issue(node, k % NUM_CORES, CMD_STORE, lines[k]);
      end
      wait_idle();
      mem_write_hold[home] = 1;

      // Evict one line at a time until a WB leaves the node and does not reach the home
      while (used < lines.size() && !stuck) begin
        int core = used % NUM_CORES;
        int wb = -1;
        since = cycle;
        issue(node, core, CMD_RD_UNIQUE, lines[used]);
        issue(node, core, CMD_STORE, lines[used]);
        used++;
        for (int i = 0; i < BACKUP_QUIET && wb < 0; i++) begin
          tick();
          wb = newest_wb(node, lines, since);
        end
        if (wb < 0) break;
        victim = ring_log[wb].header.addr;
        tick(100);
        stuck = find_event(victim, MSG_WB, home, 1, since) < 0;
      end
      $display("[%0d] node %0d: %0d lines used, %s", cycle, node, used, pick(
               stuck, "the last WB waits on the ring", "no WB waits on the ring"));

      // Read the victim again from another core
      since = cycle;
      if (stuck) begin
        issue(node, (used + 3) % NUM_CORES, CMD_RD_SHARED, victim);
        wait_event(victim, MSG_RD_SHARED, home, 1, since, HOLD_WAIT, seen);
        tick(50);
      end
      mem_write_hold[home] = 0;
      progress_cycle = cycle;
      wait_idle();
      tick(200);

      // Check that the request reached the home before the WB that it waits for
      if (stuck) begin
        request   = find_event(victim, MSG_RD_SHARED, home, 1, since);
        writeback = find_event(victim, MSG_WB, home, 1, 0);
        if (request >= 0 && writeback >= 0 && ring_log[request].cycle < ring_log[writeback].cycle)
        begin
          hit(row);
          $display("[%0d] R4: RdShared for line %h reached home %0d at cycle %0d, its WB at %0d",
                   cycle, victim, home, ring_log[request].cycle, ring_log[writeback].cycle);
        end
      end
      for (int k = 0; k < used; k++) issue(node, (k + 3) % NUM_CORES, CMD_READ, lines[k]);
      wait_idle();
    end
    report_rows();
    require_rows('{row});
  endtask

  // Snoops that reached a node for a list of lines after a cycle
  static function automatic int snoops_at(int node, line_addr_t lines[$], longint unsigned since);
    int total = 0;
    foreach (lines[k]) begin
      total += count_events(lines[k], MSG_SNP_INV, node, 1, since);
      total += count_events(lines[k], MSG_SNP_SHARED, node, 1, since);
    end
    return total;
  endfunction

  // One set overfilled at a node in one way, then every line taken by another node
  static task automatic evict_phase(string name, int home, int node, int requester, int set_free,
                                    int tag_base);
    line_addr_t lines[$];
    line_addr_t flush[$];
    longint unsigned since;
    int snoops;
    set_lines(home, set_free, WAYS + 8, tag_base, lines);
    foreach (lines[k]) begin
      int core = k % NUM_CORES;
      case (name)
        "clean": begin
          issue(node, core, CMD_RD_SHARED, lines[k]);
          issue(node, core, CMD_EVICT_CLEAN, lines[k]);
        end
        "dirty": begin
          issue(node, core, CMD_RD_UNIQUE, lines[k]);
          issue(node, core, CMD_STORE, lines[k]);
          issue(node, core, CMD_WB_DIRTY, lines[k]);
        end
        default: issue(node, core, CMD_RD_SHARED, lines[k]);
      endcase
      wait_idle();
    end

    // Send queued victim addresses home with a few more requests
    for (int k = 0; k < 3; k++) begin
      line_addr_t extra = fresh_line(home);
      flush.push_back(extra);
      issue(node, 0, CMD_RD_SHARED, extra);
      wait_idle();
    end
    tick(100);

    since = cycle;
    foreach (lines[k]) begin
      issue(requester, k % NUM_CORES, CMD_RD_UNIQUE, lines[k]);
      issue(requester, k % NUM_CORES, CMD_STORE, lines[k]);
    end
    wait_idle();
    snoops = snoops_at(node, lines, since);
    $display("[%0d] %s victims: node %0d held %0d of %0d lines of one set, %0d snoops reached it",
             cycle, name, node, WAYS, lines.size(), snoops);
    if (snoops > WAYS)
      tb_error($sformatf(
               "%s victims: %0d snoops reached node %0d, which holds at most %0d lines of the set",
               name,
               snoops,
               node,
               WAYS
               ));
    else if (snoops < WAYS)
      tb_error($sformatf(
               "%s victims: only %0d snoops reached node %0d, which held %0d lines of the set",
               name,
               snoops,
               node,
               WAYS
               ));
    else hit($sformatf("%s victims leave the filter exact", name));
    foreach (lines[k]) issue(node, k % NUM_CORES, CMD_READ, lines[k]);
    wait_idle();
  endtask

  // R3: evictions forced by lines of one set, with no snoop for a line the node has dropped
  static task automatic test_snoop_set_evict();
    start_complex();
    snoop_setup();
    for (int trio = 0; trio < 1; trio++) begin
      evict_phase("clean", trio_home[trio], trio_node[trio], trio_requester[trio], 56 + 3 * trio,
                  10000 + 300 * trio);
      evict_phase("dirty", trio_home[trio], trio_node[trio], trio_requester[trio], 57 + 3 * trio,
                  10100 + 300 * trio);
      evict_phase("core-held", trio_home[trio], trio_node[trio], trio_requester[trio],
                  58 + 3 * trio, 10200 + 300 * trio);
    end
    report_rows();
    require_rows('{"clean victims leave the filter exact", "dirty victims leave the filter exact",
                 "core-held victims leave the filter exact"});
  endtask

  // Pools with private lines and a share of lines used by every node
  static function automatic void make_shared_pools(int private_lines, int shared_lines,
                                                   int tag_base);
    line_addr_t shared[$];
    make_private_pools(private_lines, tag_base);
    for (int k = 0; k < shared_lines; k++)
    shared.push_back(make_line(k % NODES, k % banks, 62 - (k / banks) % 4, tag_base + 500 + k));
    for (int slot = 0; slot < slots(); slot++) begin
      for (int k = 0; k < shared_lines / 2; k++)
      pool[slot].push_back(shared[(slot+3*k)%shared_lines]);
    end
  endfunction

  static function automatic void classify_pools();
    line_addr_t seen[line_addr_t];
    line_addr_t lines[$];
    for (int slot = 0; slot < slots(); slot++) foreach (pool[slot][k]) seen[pool[slot][k]] = 1;
    foreach (seen[line]) lines.push_back(line);
    classify_lines(lines);
  endfunction

  // Random traffic on shared and private lines under the three backpressure phases
  static task automatic test_snoop_random();
    start_complex();
    snoop_setup();
    make_shared_pools(12, 16, 11000);
    for (int slot = 0; slot < slots(); slot++) begin
      random_mix(slot, 30);
      weight[slot][ACT_DROP] = 5;
    end
    clear_stats();
    backpressure_phases(3000, 2000);
    stop_random();
    wait_idle();
    tick(200);
    report_random();
    classify_pools();
    report_rows();
    if (ring_snoops() == 0) tb_error("random traffic sent no snoop on the ring");
    if (total_fills() < 20 * slots())
      tb_error($sformatf("random traffic made little progress, %0d fills", total_fills()));
  endtask

  // Reset of every node in mid-traffic on shared lines, then a request in the first cycle it can go
  static task automatic test_snoop_reset();
    start_complex();
    snoop_setup();
    make_shared_pools(8, 16, 12000);
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 40);
    bp_phase = PHASE_RANDOM;
    tick(2000);
    if (ring_snoops() == 0) tb_error("no snoop on the ring before the reset");
    $display("[%0d] resetting every node in mid-traffic, %0d snoops so far", cycle, ring_snoops());
    watchdog_on = 0;
    stop_random();
    for (int slot = 0; slot < slots(); slot++) begin
      first_credit_cycle[slot]  = 0;
      first_request_cycle[slot] = 0;
    end
    reset_complex(6);
    bp_phase = PHASE_FULL_RATE;
    ring_log.delete();

    // One read per port of a line that the other nodes also read
    for (int n = 0; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++)
      issue(n, core, CMD_RD_SHARED, make_line(core % NODES, core % banks, 63, 12900 + core));
    end
    wait_active();
    watchdog_on = 1;
    progress_cycle = cycle;
    wait_idle();
    for (int slot = 0; slot < slots(); slot++) begin
      if (first_credit_cycle[slot] != active_rise_cycle[slot])
        tb_error($sformatf(
                 "%s: first request credit %0d cycles after core_active rose",
                 slot_name(
                     slot
                 ),
                 first_credit_cycle[slot] - active_rise_cycle[slot]
                 ));
      if (first_request_cycle[slot] != first_credit_cycle[slot])
        tb_error($sformatf(
                 "%s: first request not sent in the cycle after its credit", slot_name(slot)));
    end
    $display("[%0d] every port took a request in its first cycle after the credit", cycle);

    // Shared traffic again after the reset
    for (int slot = 0; slot < slots(); slot++) random_mix(slot, 40);
    clear_stats();
    bp_phase = PHASE_RANDOM;
    tick(2000);
    stop_random();
    bp_phase = PHASE_FULL_RATE;
    wait_idle();
    report_random();
    if (ring_snoops() == 0) tb_error("no snoop on the ring after the reset");
    if (total_fills() < 10 * slots())
      tb_error($sformatf("little progress after the reset, %0d fills", total_fills()));
  endtask

  // The responder answers for the cache while the tags are initialized. In the standalone build the
  // home snoops the cache for every I/O read and write, so I/O queued through a reset meets the walk.
  static task automatic test_snoop_init();
    line_addr_t written[$];
    if (RING_EN) fatal("needs the standalone build");
    start_complex();
    snoop_setup();
    for (int round = 0; round < INIT_ROUNDS; round++) begin
      line_addr_t reads[$];
      int reads_before = io_reads_done[0];
      int writes_before = io_writes_done[0];
      int early_reads = 0;
      int early_writes = 0;

      // Read what the last round wrote and write new lines, all offered as the reset ends
      reads = written;
      written.delete();
      for (int k = 0; k < 4; k++)
      written.push_back(make_line(0, k % banks, 30, 13000 + 8 * round + k));
      if (round == 0) foreach (written[k]) reads.push_back(make_line(0, k % banks, 31, 13100 + k));
      foreach (reads[k]) io_issue(0, IO_READ, k, reads[k], '0);
      foreach (written[k])
      io_issue(0, IO_WRITE, 4 + k, written[k], k % 2 == 0 ? '1 : 64'h00ff_0000_ffff_00f0);
      watchdog_on = 0;
      reset_complex(0);

      // Count the I/O that completes before the core ports become active
      for (int i = 0; i < ACTIVE_TIMEOUT && !all_active(); i++) begin
        early_reads  = io_reads_done[0] - reads_before;
        early_writes = io_writes_done[0] - writes_before;
        tick();
      end
      wait_active();
      watchdog_on = 1;
      progress_cycle = cycle;
      wait_idle();
      $display(
          "[%0d] round %0d: %0d I/O reads and %0d writes done before core_active, %0d snoops answered by the responder",
          cycle, round, early_reads, early_writes, responder_answers[0]);

      // Match every early completion to a snoop that the responder answered
      if (responder_answers[0] < early_reads + early_writes)
        tb_error($sformatf(
                 "%0d I/O requests completed during the tag walk, but the responder answered %0d snoops",
                 early_reads + early_writes,
                 responder_answers[0]
                 ));
      else if (early_reads + early_writes != 0)
        hit("snoop answered by the responder during the tag walk");
      if (io_reads_done[0] - reads_before != reads.size() ||
          io_writes_done[0] - writes_before != written.size())
        tb_error($sformatf(
                 "round %0d: %0d of %0d I/O reads and %0d of %0d writes completed",
                 round,
                 io_reads_done[0] - reads_before,
                 reads.size(),
                 io_writes_done[0] - writes_before,
                 written.size()
                 ));

      // Read every line that the port touched from the cores
      foreach (written[k]) issue(0, k, CMD_READ, written[k]);
      foreach (reads[k]) issue(0, 4 + k % 4, CMD_READ, reads[k]);
      wait_idle();
    end
    report_rows();
    require_rows('{"snoop answered by the responder during the tag walk"});
  endtask

  // Answers of one node's snoop handler for a line after a cycle, sorted into rows. A SnpShared
  // answered S with no data and no core snoop, at a node whose last answer for the line was S,
  // found the node in S with no owner core (S4).
  static function automatic void classify_shared_reads(line_addr_t addr, longint unsigned since,
                                                       ref int answers);
    longint unsigned snoop_cycle = 0;
    msg_type_e snoop_kind = MSG_SNP_SHARED;
    bit node_shared = 0;
    bit snoop_open = 0;
    foreach (responder_log[i]) begin
      responder_event_t event_now = responder_log[i];
      msg_hdr_t header = event_now.header;
      if (header.addr != addr) continue;
      if (!event_now.answer) begin
        snoop_cycle = event_now.cycle;
        snoop_kind  = header.msg_type;
        snoop_open  = 1;
        continue;
      end
      if (!snoop_open) begin
        tb_error($sformatf("line %h: answer at cycle %0d with no snoop", addr, event_now.cycle));
        continue;
      end
      snoop_open = 0;
      if (event_now.cycle >= since && snoop_kind == MSG_SNP_SHARED && node_shared) begin
        int core_snoops = 0;
        foreach (core_snoop_log[k]) begin
          if (core_snoop_log[k].addr == addr && core_snoop_log[k].slot < NUM_CORES &&
              core_snoop_log[k].cycle >= snoop_cycle && core_snoop_log[k].cycle <= event_now.cycle)
            core_snoops++;
        end
        answers++;
        if (header.state != STATE_S || header.has_data)
          tb_error($sformatf(
                   "line %h: node in S answered SnpShared with %s%s, expected SnpRsp S and no data",
                   addr,
                   state_name(
                       header.state
                   ),
                   pick(
                       header.has_data, " and data", ""
                   )
                   ));
        else if (core_snoops != 0)
          tb_error($sformatf(
                   "line %h: node in S snooped %0d cores for a SnpShared", addr, core_snoops));
        else hit("S4 node S");
      end
      node_shared = header.state == STATE_S;
    end
  endfunction

  // Row S4 in the standalone build, where every RdOnce snoops the cache with SnpShared. The first
  // I/O read of a line that the node owns leaves it in S, and the reads after it find S.
  static task automatic test_snoop_shared_reads();
    int answers = 0;
    int reads = 0;
    if (RING_EN) fatal("needs the standalone build");
    start_complex();
    snoop_setup();
    responder_log.delete();
    responder_log_on = 1;
    for (int trial = 0; trial < 2 * SWEEP_TRIALS; trial++) begin
      setup_e setup = setup_e'(trial % 4);
      int core = 3 + trial % 3;
      line_addr_t line = make_line(0, trial % banks, 20 + trial, 15000 + trial);
      longint unsigned since;
      int reads_before = io_reads_done[0];

      // The owning core keeps S or drops the line when the first read snoops it
      snoop_keeps_shared[slot_of(0, 1)] = trial % 2 == 1;
      snoop_keeps_shared[slot_of(0, 2)] = trial % 2 == 1;
      setup_line(setup, 0, 0, line);
      io_read_line(0, trial % 16, line);
      wait_idle();

      // Two reads with different IDs, so one can find the line busy, then a third alone
      since = cycle;
      io_read_line(0, (trial + 1) % 16, line);
      io_read_line(0, (trial + 2) % 16, line);
      wait_idle();
      io_read_line(0, (trial + 3) % 16, line);
      wait_idle();
      reads += io_reads_done[0] - reads_before;
      classify_shared_reads(line, since, answers);

      // Cores read it, one of them for the first time
      issue(0, core, CMD_READ, line);
      issue(0, 6, CMD_READ, line);
      wait_idle();
    end
    responder_log_on = 0;
    $display("[%0d] %0d I/O reads checked by the reference model, %0d SnpShared answered from S",
             cycle, reads, answers);
    report_rows();
    require_rows('{"S4 node S"});
  endtask

  // ---------------------------------------------------------------------
  // Reserved requests granted within their bound (design review R2)

  // Follow every reservation of a line from the answers that left its home. The specification
  // bounds the wait in transactions on the line, eight at most, and gives no cycle figure, so the
  // cycles are reported and the transactions are checked.
  static function automatic void check_reservations(line_addr_t line, int home, ref int taken,
                                                    ref int granted, ref longint unsigned worst,
                                                    ref int most_passed);
    bit open[NUM_AGENTS];
    txn_t txn[NUM_AGENTS];
    longint unsigned start[NUM_AGENTS];
    int passed[NUM_AGENTS];
    longint unsigned total = 0;
    foreach (open[a]) open[a] = 0;
    foreach (ring_log[i]) begin
      msg_hdr_t header = ring_log[i].header;
      int agent = int'(header.requester);
      if (ring_log[i].at_input || ring_log[i].node != home || header.addr != line) continue;
      if (!(header.msg_type inside {MSG_DATA, MSG_GRANT_E, MSG_RETRY, MSG_COMP})) continue;

      // Open a reservation at its first reserved Retry
      if (header.msg_type == MSG_RETRY) begin
        if (header.reserved && !open[agent]) begin
          open[agent] = 1;
          txn[agent] = header.txn;
          start[agent] = ring_log[i].cycle;
          passed[agent] = 0;
          taken++;
        end
        continue;
      end

      // Close it at its grant, and count every other grant of the line against the open ones
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (!open[a]) continue;
        if (a == agent && header.txn == txn[a]) begin
          longint unsigned waited = ring_log[i].cycle - start[a];
          open[a] = 0;
          granted++;
          total += waited;
          if (waited > worst) worst = waited;
          if (passed[a] > most_passed) most_passed = passed[a];
          if (verbose)
            $display("[%0d] agent %0d granted %0d cycles after its reservation, %0d passed it",
                     ring_log[i].cycle, a, waited, passed[a]);
        end else begin
          passed[a]++;
          if (passed[a] == NUM_AGENTS + 1)
            tb_error($sformatf(
                     "line %h: the reservation of agent %0d taken at cycle %0d was passed over by %0d grants",
                     line,
                     a,
                     start[a],
                     passed[a]
                     ));
        end
      end
    end
    foreach (open[a])
    if (open[a])
      tb_error($sformatf(
               "line %h: the reservation of agent %0d taken at cycle %0d was never granted",
               line,
               a,
               start[a]
               ));
    if (granted != 0)
      $display("[%0d] %0d reservations granted, on average %0d cycles after they were taken",
               cycle, granted, int'(total / longint'(granted)));
  endfunction

  static function automatic int retries_on_ring();
    int total = 0;
    for (int link = 0; link < 2 * MAX_NODES; link++) total += link_retries[link];
    return total;
  endfunction

  // Cores and I/O ports of three nodes on one line of node 0, while node 2 also misses elsewhere
  static task automatic test_retry_starvation();
    import sp_node_regs_pkg::*;
    int home = 0;
    line_addr_t hot = make_line(home, 0, 35, 16000);
    int taken = 0;
    int granted = 0;
    longint unsigned worst = 0;
    int most_passed = 0;
    start_complex();
    snoop_setup();
    apb_expect(home, SP_NODE_RETRY_OFFSET, SP_NODE_RETRY_RESET, "RETRY after reset");

    // Start the cores, with half of node 2's cores also on lines of every home
    for (int n = 1; n < NODES; n++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int slot = slot_of(n, core);
        pool[slot].delete();
        pool[slot].push_back(hot);
        if (n == 2 && core >= NUM_CORES / 2)
          for (int k = 0; k < 8; k++)
          pool[slot].push_back(make_line(k % NODES, k % banks, 36, 16100 + 8 * core + k));
        random_mix(slot, 25);
        weight[slot][ACT_DROP] = 5;
      end
    end
    clear_stats();

    // Feed the I/O ports a read or a write of the line every 200 cycles
    for (int step = 0; step < STARVE_CYCLES / 200; step++) begin
      for (int n = 1; n < NODES; n++) begin
        if ((step + n) % 3 == 0) io_write_line(n, step % 16, hot, step % 2 == 0 ? io_partial_mask() : '1);
        else io_read_line(n, (step + n) % 16, hot);
      end
      tick(200);
      if (step % 5 == 4)
        $display("[%0d] %0d fills, %0d Retries on the ring so far", cycle, total_fills(),
                 retries_on_ring());
    end
    stop_random();
    wait_idle();
    tick(200);

    // Measure every reservation from its first reserved Retry to its grant
    check_reservations(hot, home, taken, granted, worst, most_passed);
    $display("[%0d] %0d Retries, %0d reservations taken, %0d granted, longest wait %0d cycles, at most %0d grants passed one (bound %0d)",
             cycle, retries_on_ring(), taken, granted, worst, most_passed, NUM_AGENTS);
    if (taken == 0) tb_error("no request was retried to the limit, so no reservation was taken");
    else hit("reservation taken and granted");

    // Read the line everywhere and check its snoops
    for (int n = 0; n < NODES; n++) issue(n, 7, CMD_READ, hot);
    wait_idle();
    classify_lines('{hot});
    report_rows();
  endtask

  // ---------------------------------------------------------------------
  // Filter sets past their ways (design review R3, R11 and R19)

  // Lines of two sets of every home in bank 0, which all index filter bank 0. A tenth of each
  // core's lines are shared with the cores of the same number on the other nodes.
  static function automatic void make_filter_pools(int sets, int lines_per_core, int tag_base,
                                                   ref line_addr_t shared[$]);
    int shared_lines = lines_per_core / 10;
    int places = MAX_NODES * sets;
    bit listed[line_addr_t];
    shared.delete();
    for (int slot = 0; slot < slots(); slot++) begin
      pool[slot].delete();
      for (int k = 0; k < lines_per_core - shared_lines; k++) begin
        int place = k % places;
        pool[slot].push_back(make_line(place % MAX_NODES, 0, 2 * (place / MAX_NODES),
                                       tag_base + (k / places) * (CORE_SLOTS + 1) + slot));
      end
      for (int k = 0; k < shared_lines; k++) begin
        int index = (slot % NUM_CORES) * shared_lines + k;
        int place = index % places;
        line_addr_t line = make_line(place % MAX_NODES, 0, 2 * (place / MAX_NODES),
                                     tag_base + (index / places) * (CORE_SLOTS + 1) + CORE_SLOTS);
        pool[slot].push_back(line);
        if (!listed.exists(line)) shared.push_back(line);
        listed[line] = 1;
      end
    end
  endfunction

  static function automatic int evictions_total();
    int total = 0;
    for (int n = 0; n < NODES; n++) total += filter_evictions[n];
    return total;
  endfunction

  // Start counting the ring traffic of one phase
  static function automatic void footprint_start(string name);
    $display("[%0d] %s: phase starts", cycle, name);
    clear_stats();
    clear_ring_counts();
    ring_count_on = 1;
    responder_log.delete();
  endfunction

  // Print messages, snoops and evictions per remote miss and the link load of one phase
  static function automatic void footprint_report(string name, int evictions);
    longint unsigned misses = ring_kind_count[RING_REQUEST];
    longint unsigned span = cycle - stats_start;
    ring_count_on = 0;
    $display("[%0d] %s: %0d remote misses, %0.2f ring messages, %0.3f snoops and %0.3f filter evictions per remote miss",
             cycle, name, misses, per_miss(ring_messages_counted(), misses),
             per_miss(ring_kind_count[RING_SNOOP], misses), per_miss(longint'(evictions), misses));
    for (int n = 0; n < NODES; n++)
    $display("  node %0d out: clockwise %0d%%, counter-clockwise %0d%% of %0d cycles", n,
             int'(ring_flits[2*n] * 100 / span), int'(ring_flits[2*n+1] * 100 / span), span);
    if (misses == 0) tb_error($sformatf("%s: no remote miss", name));
  endfunction

  static function automatic void footprint_traffic();
    for (int slot = 0; slot < slots(); slot++) footprint_mix(slot, 30);
  endfunction

  static function automatic bit directed_done();
    for (int slot = 0; slot < slots(); slot++) if (cmd_q[slot].size() != 0) return 0;
    return 1;
  endfunction

  // Wait until every directed command has left its queue. A load, store, hint or writeback waits
  // there for the fill of its line, so those fills are done too.
  static task automatic wait_directed();
    longint unsigned start = cycle;
    while (!directed_done()) begin
      if (cycle - start > longint'(IDLE_TIMEOUT)) begin
        show_pending();
        fatal("directed commands still queued");
      end
      tick();
    end
  endtask

  static function automatic bit io_done();
    for (int n = 0; n < NODES; n++)
    if (io_burst_q[n].size() != 0 || io_cmd_q[n].size() != 0 || io_open[n] != 0) return 0;
    return 1;
  endfunction

  static task automatic wait_io();
    longint unsigned start = cycle;
    while (!io_done()) begin
      if (cycle - start > longint'(IDLE_TIMEOUT)) begin
        show_pending();
        fatal("I/O bursts still open");
      end
      tick();
    end
  endtask

  // Poll POWER_STATUS until no power sequence runs, then check the state that it left
  static task automatic wait_power(int node, logic [31:0] expected, string what);
    import sp_node_regs_pkg::*;
    logic [31:0] status;
    bit error;
    longint unsigned start = cycle;
    forever begin
      apb_transfer(node, 1'b0, SP_NODE_POWER_STATUS_OFFSET, '0, status, error);
      if (error) tb_error($sformatf("node %0d: PSLVERR on a read of POWER_STATUS", node));
      else if ((status & 32'(SP_NODE_POWER_STATUS_BUSY_MASK)) == 0) break;
      if (cycle - start > longint'(IDLE_TIMEOUT))
        fatal($sformatf("node %0d: %s still running after %0d cycles", node, what, IDLE_TIMEOUT));
      tick(8);
    end
    $display("[%0d] node %0d: %s done, POWER_STATUS %h", cycle, node, what, status);
    if (status != expected)
      tb_error($sformatf("node %0d: POWER_STATUS %h after %s, expected %h", node, status, what,
                         expected));
  endtask

  static task automatic wait_cores_active(int node);
    for (int i = 0; i < ACTIVE_TIMEOUT; i++) begin
      bit active = 1;
      for (int core = 0; core < NUM_CORES; core++)
      if (!core_active_seen[slot_of(node, core)]) active = 0;
      if (active) return;
      tick();
    end
    fatal($sformatf("node %0d: core_active still low %0d cycles after cache on", node,
                    ACTIVE_TIMEOUT));
  endtask

  // Turn the caches of two nodes off and on again. The flush drops their clean lines without a
  // message, so their home keeps the filter entries of those lines.
  static task automatic cache_off_on(int first, int second);
    import sp_node_regs_pkg::*;
    logic [31:0] off_status = 32'(2) << SP_NODE_POWER_STATUS_CACHE_STATE_SHIFT;
    apb_write(first, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK);
    apb_write(second, SP_NODE_POWER_CTRL_OFFSET, SP_NODE_POWER_CTRL_CACHE_OFF_MASK);
    wait_power(first, off_status, "cache off");
    wait_power(second, off_status, "cache off");
    apb_write(first, SP_NODE_POWER_CTRL_OFFSET, 0);
    apb_write(second, SP_NODE_POWER_CTRL_OFFSET, 0);
    wait_power(first, 32'(SP_NODE_POWER_STATUS_GROUP_ACTIVE_MASK), "cache on");
    wait_power(second, 32'(SP_NODE_POWER_STATUS_GROUP_ACTIVE_MASK), "cache on");
    wait_cores_active(first);
    wait_cores_active(second);
  endtask

  // Write WAY_ENABLE on every node and wait for the sequences
  static task automatic set_groups(int groups, string what);
    import sp_node_regs_pkg::*;
    for (int n = 0; n < NODES; n++) apb_write(n, SP_NODE_WAY_ENABLE_OFFSET, 32'(groups));
    for (int n = 0; n < NODES; n++)
    wait_power(n, 32'(groups) << SP_NODE_POWER_STATUS_GROUP_ACTIVE_SHIFT, what);
  endtask

  // Fresh line of the overfilled set. It sits in one cache set of bank 1 at every node, so it
  // shares no cache set and no filter bank with the random pools of bank 0.
  static function automatic line_addr_t overfill_line(int home, int set_free, ref int tag,
                                                      ref line_addr_t lines[$]);
    line_addr_t line = make_line(home, 1, set_free, tag);
    tag++;
    lines.push_back(line);
    return line;
  endfunction

  static function automatic place_e clean_kind(int k);
    if (k % 2 == 0) return PLACE_CORE_CLEAN;
    return PLACE_NODE_CLEAN;
  endfunction

  static function automatic place_e dirty_kind(int k);
    if (k % 2 == 0) return PLACE_CORE_DIRTY;
    return PLACE_NODE_DIRTY;
  endfunction

  // Have a node hold a line, clean or dirty, in a core or in the array alone, and record the node
  // as a holder
  static function automatic void place_line(int node, line_addr_t line, place_e kind);
    int core = $urandom_range(NUM_CORES - 1, 0);
    logic [MAX_NODES-1:0] holders = '0;
    if (overfill_placed.exists(line)) holders = overfill_placed[line];
    if (kind == PLACE_CORE_CLEAN || kind == PLACE_NODE_CLEAN) begin
      issue(node, core, CMD_RD_SHARED, line);
      issue(node, core, CMD_LOAD, line);
      if (kind == PLACE_NODE_CLEAN) issue(node, core, CMD_EVICT_CLEAN, line);
    end else begin
      issue(node, core, CMD_RD_UNIQUE, line);
      issue(node, core, CMD_STORE, line);
      if (kind == PLACE_NODE_DIRTY) issue(node, core, CMD_WB_DIRTY, line);
    end
    holders[node] = 1'b1;
    overfill_placed[line] = holders;
  endfunction

  // Sort every snoop for a line of the set that reached a node after a cycle, with its answer.
  // The refill asks only for lines that nobody holds, so none of its requests snoops a line of
  // the set, and every SnpInv for one comes from a filter eviction.
  static function automatic void collect_evictions(string name, longint unsigned since,
                                                   ref line_addr_t evicted[$]);
    logic [MAX_NODES-1:0] open[line_addr_t];
    evicted.delete();
    overfill_snooped.delete();
    overfill_answered.delete();
    overfill_dirty.delete();
    foreach (responder_log[i]) begin
      responder_event_t event_now = responder_log[i];
      msg_hdr_t header = event_now.header;
      line_addr_t line = header.addr;
      int node = event_now.answer ? int'(header.src_node) : int'(header.dst_node);
      logic [MAX_NODES-1:0] holders;
      if (event_now.cycle < since || !overfill_placed.exists(line)) continue;
      if (!event_now.answer) begin
        if (header.msg_type != MSG_SNP_INV) begin
          tb_error($sformatf("%s: %s for line %h reached node %0d during the refill", name,
                             header.msg_type.name(), line, node));
          continue;
        end
        if (!overfill_snooped.exists(line)) begin
          evicted.push_back(line);
          overfill_snooped[line] = '0;
          overfill_answered[line] = '0;
          overfill_dirty[line] = '0;
          open[line] = '0;
        end
        holders = overfill_snooped[line];
        holders[node] = 1'b1;
        overfill_snooped[line] = holders;
        holders = open[line];
        holders[node] = 1'b1;
        open[line] = holders;
      end else if (open.exists(line) && open[line][node]) begin
        holders = open[line];
        holders[node] = 1'b0;
        open[line] = holders;
        if (header.state != STATE_I) begin
          tb_error($sformatf("%s: node %0d answered the SnpInv of the eviction of line %h with %s",
                             name, node, line, state_name(header.state)));
        end else begin
          holders = overfill_answered[line];
          holders[node] = 1'b1;
          overfill_answered[line] = holders;
        end
        if (header.has_data) begin
          holders = overfill_dirty[line];
          holders[node] = 1'b1;
          overfill_dirty[line] = holders;
        end
      end
    end
  endfunction

  // Check every line that the evictions invalidated: each node given the line got SnpInv and
  // answered I, and the reference model finds it in none of that node's cores
  static function automatic void check_evictions(string name, line_addr_t evicted[$], ref int live,
                                                 ref int stale, ref int dirty);
    live  = 0;
    stale = 0;
    dirty = 0;
    foreach (evicted[k]) begin
      line_addr_t line = evicted[k];
      logic [MAX_NODES-1:0] missed = overfill_placed[line] & ~overfill_snooped[line];
      logic [MAX_NODES-1:0] silent = overfill_snooped[line] & ~overfill_answered[line];
      if (overfill_stale.exists(line)) stale++;
      else live++;
      if (overfill_dirty[line] != '0) dirty++;
      if (missed != '0)
        tb_error($sformatf("%s: the eviction of line %h sent no SnpInv to nodes %b, which were given the line",
                           name, line, missed));
      if (silent != '0)
        tb_error($sformatf("%s: nodes %b never answered the SnpInv of the eviction of line %h with I",
                           name, silent, line));
      for (int n = 0; n < NODES; n++)
      if (overfill_answered[line][n])
        ref_model.node_invalidated(n, line, $sformatf("%s eviction", name));
    end
  endfunction

  // Read every evicted line through the I/O ports, which must return what the eviction left in
  // memory. Then overwrite every line of the set with I/O writes, which empties the set, and read
  // each evicted line at the nodes it was taken from, which must miss and see the new data.
  static task automatic recheck_set(string name, line_addr_t lines[$], line_addr_t evicted[$]);
    int reads = 0;
    foreach (evicted[k]) io_read_line(k % NODES, k % 16, evicted[k]);
    wait_io();
    foreach (lines[k]) io_write_line((k + 1) % NODES, k % 16, lines[k], '1);
    wait_io();
    foreach (evicted[k]) begin
      for (int n = 0; n < NODES; n++) begin
        if (overfill_snooped[evicted[k]][n]) begin
          issue(n, $urandom_range(NUM_CORES - 1, 0), CMD_READ, evicted[k]);
          reads++;
        end
      end
    end
    wait_directed();
    $display("[%0d] %s: %0d evicted lines read through I/O, %0d lines of the set written, %0d reads at the nodes the evictions invalidated",
             cycle, name, evicted.size(), lines.size(), reads);
  endtask

  // Compare the evictions with what the specification's filter layout gives for the entries built
  static function automatic void check_eviction_count(string name, int home, int found, int least,
                                                      int most, int strobes);
    $display("[%0d] %s: %0d filter evictions at home %0d seen as SnpInv for lines of the set, %0d to %0d by the specification's 64 ways and 16 overflow entries, %0d counted by the home's eviction strobe",
             cycle, name, found, home, least, most, strobes);
    if (found == 0) tb_error($sformatf("%s: no filter eviction at home %0d", name, home));
    else if (found < least || found > most)
      tb_error($sformatf("%s: %0d filter evictions at home %0d, the specification's layout gives %0d to %0d",
                         name, found, home, least, most));
    if (strobes < found)
      tb_error($sformatf("%s: SnpInv for %0d evicted lines, but the home's eviction strobe counted %0d",
                         name, found, strobes));
  endfunction

  // Collect, check and count the evictions of a refill, then check the set's data
  static task automatic finish_overfill(string name, int home, line_addr_t lines[$],
                                        longint unsigned since, int strobes, int least, int most,
                                        output int evictions);
    line_addr_t evicted[$];
    int live;
    int stale;
    int dirty;
    collect_evictions(name, since, evicted);
    check_evictions(name, evicted, live, stale, dirty);
    evictions = evicted.size();
    $display("[%0d] %s: %0d lines evicted, %0d of them held by nodes (%0d answered with dirty data) and %0d stale entries",
             cycle, name, evictions, live, dirty, stale);
    check_eviction_count(name, home, evictions, least, most, strobes);
    recheck_set(name, lines, evicted);
  endtask

  // Four nodes fill one filter set, two of them drop their lines with cache off, and those two
  // fill it again past its ways and overflow entries. The entries of the dropped lines stay, so
  // every entry that the refill needs beyond the set's room is a filter eviction.
  static task automatic overfill_cache_off(string name, int home, int set_free, int live_first,
                                           int live_second, int stale_first, int stale_second,
                                           bit dirty, int shared_lines, bit hold_writes,
                                           int tag_base, output int evictions);
    line_addr_t lines[$];
    line_addr_t first_lines[$];
    int tag = tag_base;
    int strobes;
    int expected;
    longint unsigned since;
    overfill_placed.delete();
    overfill_stale.delete();

    // Fill one line per node at a time, so live and stale entries alternate in the ways
    for (int k = 0; k < WAYS; k++) begin
      place_e live_kind = dirty ? dirty_kind(k) : clean_kind(k);
      line_addr_t line = overfill_line(home, set_free, tag, lines);
      first_lines.push_back(line);
      place_line(live_first, line, live_kind);
      if (k < WAYS - shared_lines)
        place_line(live_second, overfill_line(home, set_free, tag, lines), live_kind);
      else place_line(live_second, first_lines[k-(WAYS-shared_lines)], PLACE_CORE_CLEAN);
      line = overfill_line(home, set_free, tag, lines);
      overfill_stale[line] = 1;
      place_line(stale_first, line, clean_kind(k));
      line = overfill_line(home, set_free, tag, lines);
      overfill_stale[line] = 1;
      place_line(stale_second, line, clean_kind(k + 1));
      wait_directed();
    end
    $display("[%0d] %s: nodes %0d and %0d hold %0d lines %s of one set of home %0d, %0d of them shared, nodes %0d and %0d %0d clean lines",
             cycle, name, live_first, live_second, 2 * WAYS - shared_lines, pick(dirty, "dirty",
             "clean"), home, shared_lines, stale_first, stale_second, 2 * WAYS);

    // Drop the stale nodes' lines without a message
    cache_off_on(stale_first, stale_second);

    // Refill past the ways and overflow entries, with memory writes held at the home if asked
    since = cycle;
    strobes = filter_evictions[home];
    if (hold_writes) mem_write_hold[home] = 1;
    for (int k = 0; k < WAYS; k++) begin
      place_line(stale_first, overfill_line(home, set_free, tag, lines),
                 dirty ? dirty_kind(k) : clean_kind(k));
      place_line(stale_second, overfill_line(home, set_free, tag, lines), clean_kind(k));
    end
    if (hold_writes) begin
      for (int i = 0; i < HELD_WRITES_LIMIT && !directed_done(); i++) tick();
      $display("[%0d] %s: refill %s with memory writes held at node %0d", cycle, name, pick(
               directed_done(), "done", "still running"), home);
      mem_write_hold[home] = 0;
      progress_cycle = cycle;
    end
    wait_directed();
    tick(EVICT_SETTLE);
    strobes = filter_evictions[home] - strobes;
    expected = lines.size() - (FILTER_WAYS + FILTER_OVERFLOW_ENTRIES);
    $display("[%0d] %s: %0d lines of the set placed, %0d of them stale at their home", cycle, name,
             lines.size(), overfill_stale.size());
    finish_overfill(name, home, lines, since, strobes, expected, expected, evictions);
  endtask

  // Every node fills one filter set and then shuts down three of its four way groups. The walk
  // reports the clean lines that it drops, but each node's victim queue for a home keeps only
  // four addresses, so at least eight entries per node stay stale, and the refill of the woken
  // groups overflows the set.
  static task automatic overfill_way_shutdown(string name, int home, int set_free, int tag_base,
                                              output int evictions);
    line_addr_t lines[$];
    line_addr_t node_lines[MAX_NODES][$];
    int tag = tag_base;
    int strobes;
    int most;
    longint unsigned since;
    overfill_placed.delete();
    overfill_stale.delete();

    // Fill the set with lines that the cores keep, so the walk's core snoops name the lines it drops
    for (int k = 0; k < WAYS; k++) begin
      for (int n = 0; n < NODES; n++) begin
        line_addr_t line = overfill_line(home, set_free, tag, lines);
        node_lines[n].push_back(line);
        place_line(n, line, PLACE_CORE_CLEAN);
      end
      wait_directed();
    end
    $display("[%0d] %s: every node holds %0d clean lines of one set of home %0d", cycle, name, WAYS,
             home);

    // Stop the random traffic, so no request carries a reported address home during the walk
    stop_random();
    wait_idle();
    since = cycle;
    set_groups(1, "way shutdown to group 0");
    for (int n = 0; n < NODES; n++) begin
      line_addr_t flushed[$];
      bit taken[line_addr_t];
      invalidated_since(n, node_lines[n], since, flushed);
      foreach (flushed[k]) taken[flushed[k]] = 1;
      foreach (taken[line]) overfill_stale[line] = 1;
      $display("[%0d] %s: the walk took %0d of node %0d's %0d lines", cycle, name, taken.size(), n,
               WAYS);
      if (taken.size() != WAYS - WAY_GROUP_WAYS)
        tb_error($sformatf("%s: the walk of three groups took %0d of node %0d's %0d lines of one set",
                           name, taken.size(), n, WAYS));
    end
    set_groups('hF, "every group awake");
    footprint_traffic();

    // Refill the woken groups
    since = cycle;
    strobes = filter_evictions[home];
    for (int k = 0; k < WAYS - WAY_GROUP_WAYS; k++)
    for (int n = 0; n < NODES; n++) place_line(n, overfill_line(home, set_free, tag, lines), clean_kind(k));
    wait_directed();
    tick(EVICT_SETTLE);
    strobes = filter_evictions[home] - strobes;
    most = lines.size() - (FILTER_WAYS + FILTER_OVERFLOW_ENTRIES);
    $display("[%0d] %s: %0d lines of the set placed, %0d of them dropped by the walk", cycle, name,
             lines.size(), overfill_stale.size());
    finish_overfill(name, home, lines, since, strobes, most - NODES * VICTIM_QUEUE_DEPTH, most,
                    evictions);
  endtask

  // Random traffic on four times as many lines as two sets of every home in bank 0 hold. Beside
  // it, each phase fills one filter set of bank 1 past its ways and overflow entries: with stale
  // entries after cache off, with stale entries after way shutdown and slow memory, and with dirty
  // lines evicted while memory writes are held at their home.
  static task automatic test_random_footprint();
    int sets = 2;
    int lines_per_core = FOOTPRINT_TIMES * WAYS * MAX_NODES * sets / NUM_CORES;
    int off_evictions;
    int shutdown_evictions;
    int held_evictions;
    int strobes;
    line_addr_t shared[$];
    start_complex();
    snoop_setup();
    responder_log.delete();
    responder_log_on = 1;
    make_filter_pools(sets, lines_per_core, 20000, shared);
    $display("[%0d] %0d lines per core over %0d lines of cache in the sets in use at each node, %0d shared",
             cycle, lines_per_core, WAYS * MAX_NODES * sets, shared.size());
    footprint_traffic();

    // Warm the random sets
    tick(2000);

    // Leave stale entries with cache off, with the usual memory
    strobes = evictions_total();
    footprint_start("cache off");
    overfill_cache_off("cache off", 1, 5, 1, 3, 0, 2, 0, 4, 0, 21000, off_evictions);
    footprint_report("cache off", evictions_total() - strobes);

    // Leave stale entries with way shutdown, with slow memory
    mem_latency_min = 100;
    mem_latency_max = 300;
    strobes = evictions_total();
    footprint_start("way shutdown");
    overfill_way_shutdown("way shutdown", 2, 6, 22000, shutdown_evictions);
    footprint_report("way shutdown", evictions_total() - strobes);
    mem_latency_min = 8;
    mem_latency_max = 60;

    // Evict dirty lines while memory writes are held at their home
    strobes = evictions_total();
    footprint_start("writes held");
    overfill_cache_off("writes held", 0, 9, 0, 2, 1, 3, 1, 0, 1, 23000, held_evictions);
    footprint_report("writes held", evictions_total() - strobes);
    progress_cycle = cycle;

    // Drain, then read every shared line on every node
    stop_random();
    wait_idle();
    for (int n = 0; n < NODES; n++) foreach (shared[k]) issue(n, k % NUM_CORES, CMD_READ, shared[k]);
    wait_idle();
    tick(200);
    classify_lines(shared);
    report_rows();
    $display("[%0d] filter evictions of the overfilled sets: %0d after cache off, %0d after way shutdown, %0d with writes held, %0d invalidations checked by the reference model",
             cycle, off_evictions, shutdown_evictions, held_evictions,
             ref_model.checked_invalidations);
    $display("[%0d] %0d filter evictions in all at the homes", cycle, evictions_total());
    if (evictions_total() == 0) tb_error("no filter set overflowed into an eviction");
  endtask

  // ---------------------------------------------------------------------
  // Held Data answers (design review R21)

  // Fill a set of a node's last bank with lines its cores hold dirty, hold memory writes at their
  // home, and miss in that set until a miss waits for its victim
  static task automatic stall_on_victims(int home, int node, int set_free, int tag_base,
                                         ref line_addr_t lines[$], ref int used, output bit stalled);
    line_addr_t evicted[$];
    set_lines(home, set_free, 6 * WAYS, tag_base, lines);
    for (int k = 0; k < WAYS; k++) begin
      issue(node, k % NUM_CORES, CMD_RD_UNIQUE, lines[k]);
      issue(node, k % NUM_CORES, CMD_STORE, lines[k]);
    end
    wait_idle();
    $display("[%0d] node %0d holds a set of dirty lines, memory writes at home %0d held", cycle,
             node, home);
    mem_write_hold[home] = 1;
    used = WAYS;
    evict_until_stalled(node, lines, used, evicted);
    stalled = outstanding[slot_of(node, (used - 1) % NUM_CORES)] != 0;
    $display("[%0d] node %0d: %0d of %0d writeback buffer entries held", cycle, node, wb_held[node],
             cfg_wb_entries(SIZE));
  endtask

  static function automatic int requests_sent_for(line_addr_t line, int node, longint unsigned since);
    return count_events(line, MSG_RD_SHARED, node, 0, since) +
        count_events(line, MSG_RD_UNIQUE, node, 0, since) +
        count_events(line, MSG_UPGRADE, node, 0, since);
  endfunction

  // A miss whose victim may be dirty, while every writeback buffer entry is held
  static task automatic test_snoop_wb_full();
    string row = "R21 miss held back under a full writeback buffer";
    int home = 0;
    int node = 1;
    int reader = 3;
    line_addr_t lines[$];
    line_addr_t clean_line = make_line(home, 0, 37, 16500);
    line_addr_t read_line = make_line(home, 0, 37, 16501);
    line_addr_t waiting;
    int used;
    bit stalled;
    bit seen;
    longint unsigned since;
    start_complex();
    snoop_setup();
    stall_on_victims(home, node, 50, 16400, lines, used, stalled);
    waiting = lines[used-1];
    since = cycle;

    // Check that the waiting miss has sent no request while the buffer is full
    if (!stalled) tb_error("no miss waited for its dirty victim");
    else if (wb_held[node] != cfg_wb_entries(SIZE))
      tb_error($sformatf("a miss waits with %0d of %0d writeback buffer entries held",
                         wb_held[node], cfg_wb_entries(SIZE)));
    else if (requests_sent_for(waiting, node, 0) != 0)
      $display("[%0d] the request for line %h left node %0d before the buffer filled", cycle,
               waiting, node);
    else begin
      hit(row);
      $display("[%0d] R21: the miss on line %h waits with every writeback buffer entry held and its request not sent",
               cycle, waiting);
    end

    // Check that a miss with no victim in the other bank and a read by another node complete
    issue(node, (used + 1) % NUM_CORES, CMD_RD_SHARED, clean_line);
    issue(reader, 2, CMD_RD_SHARED, read_line);
    wait_event(clean_line, MSG_DATA, node, 1, since, HOLD_WAIT, seen);
    for (int i = 0; i < HOLD_WAIT && fills_done[slot_of(reader, 2)] == 0; i++) tick();
    tick(50);
    if (outstanding[slot_of(node, (used + 1) % NUM_CORES)] != 0)
      tb_error($sformatf("node %0d: a miss with no victim waited behind the full writeback buffer",
                         node));
    if (outstanding[slot_of(reader, 2)] != 0)
      tb_error($sformatf("node %0d: a read of home %0d waited while node %0d's WBs were held", reader,
                         home, node));
    if (requests_sent_for(waiting, node, since) != 0 && wb_held[node] == cfg_wb_entries(SIZE))
      tb_error($sformatf("the miss on line %h sent its request while the buffer stayed full",
                         waiting));

    // Drain the WBs, then read every line from another node
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    wait_idle();
    tick(200);
    for (int k = 0; k < used; k++) issue(reader, k % NUM_CORES, CMD_READ, lines[k]);
    issue(reader, 7, CMD_READ, clean_line);
    wait_idle();
    report_rows();
    require_rows('{row});
  endtask

  // The snoop worker answers while other snoop answers fill the bank's answer queue
  static task automatic test_snoop_worker_slot();
    string row = "R21 worker answer in the slot kept for it";
    int home = 0;
    int node = 1;
    int requester = 3;
    int owner_slot = slot_of(node, 3);
    line_addr_t worked = make_line(home, 0, 38, 16600);
    line_addr_t others[$];
    line_addr_t lines[$];
    int used;
    int seen_before;
    int answer;
    bit stalled;
    longint unsigned since;
    start_complex();
    snoop_setup();

    // Make ten lines of bank 0 dirty in the array and one dirty in core 3
    for (int k = 0; k < 10; k++) others.push_back(make_line(home, 0, 39, 16610 + k));
    foreach (others[k]) begin
      int core = (k % 7 < 3) ? k % 7 : k % 7 + 1;
      issue(node, core, CMD_RD_UNIQUE, others[k]);
      issue(node, core, CMD_STORE, others[k]);
      issue(node, core, CMD_WB_DIRTY, others[k]);
    end
    issue(node, 3, CMD_RD_UNIQUE, worked);
    issue(node, 3, CMD_STORE, worked);
    wait_idle();

    // Block the node's response class with WBs that the home cannot write
    stall_on_victims(home, node, 51, 16700, lines, used, stalled);
    if (!stalled) $display("[%0d] no miss waited for its victim", cycle);

    // Watch bank 0, and hold the owner core's answer so the worker stays busy
    answers_inside.delete();
    answer_watch_line = worked;
    answer_watch_bank = 0;
    watch_working = 0;
    watch_active = 0;
    watch_finished = 0;
    watch_left = 0;
    watch_reached = 0;
    watch_most_others = 0;
    answer_watch_node = node;
    snoop_hold[owner_slot] = 1;
    seen_before = snoops_seen[owner_slot];
    since = cycle;
    issue(requester, 0, CMD_RD_SHARED, worked);
    for (int i = 0; i < 4 * HOLD_WAIT && snoops_seen[owner_slot] == seen_before; i++) tick();
    if (snoops_seen[owner_slot] == seen_before)
      tb_error($sformatf("%s never received the snoop for line %h", slot_name(owner_slot), worked));

    // Snoop the array lines, whose answers fill the queue, then let the worker finish
    foreach (others[k]) issue(requester, 1 + k % 7, CMD_RD_SHARED, others[k]);
    tick(HOLD_WAIT);
    $display("[%0d] %0d other answers listed in bank 0 of node %0d while its worker waits", cycle,
             answers_inside.size(), node);
    snoop_hold[owner_slot] = 0;
    tick(HOLD_WAIT);
    $display("[%0d] worker %s, its answer %s, at most %0d other answers beside it with the output blocked",
             cycle, pick(watch_finished, "finished", "not finished"), pick(
             watch_left, "left the bank", "still in the bank"), watch_most_others);

    // Drain, check the worker's answer carried the core's data, and read every line
    mem_write_hold[home] = 0;
    progress_cycle = cycle;
    wait_idle();
    tick(200);
    answer_watch_node = -1;
    if (watch_reached) hit(row);
    answer = find_event(worked, MSG_SNP_RSP, node, 0, since);
    if (answer < 0) tb_error($sformatf("node %0d never answered the snoop for line %h", node, worked));
    else if (!ring_log[answer].header.has_data)
      tb_error($sformatf("node %0d answered for its dirty line %h without data", node, worked));
    issue(requester, 0, CMD_LOAD, worked);
    for (int k = 0; k < used; k++) issue(2, k % NUM_CORES, CMD_READ, lines[k]);
    foreach (others[k]) issue(2, k % NUM_CORES, CMD_READ, others[k]);
    issue(2, 7, CMD_READ, worked);
    wait_idle();
    classify_lines('{worked});
    report_rows();
    require_rows('{row});
  endtask

  static task automatic run_snoop_test(string name);
    if (!RING_EN || NODES != MAX_NODES) fatal("needs the four-node ring");
    case (name)
      "top_snp_shared_rows": test_snoop_shared_rows();
      "top_snp_inv_rows": test_snoop_inv_rows();
      "top_snp_lost_victim": test_snoop_lost_victim();
      "top_snp_wb_buffer": test_snoop_wb_buffer();
      "top_snp_held_fill": test_snoop_held_fill();
      "top_snp_upgrade_cross": test_snoop_upgrade_cross();
      "top_snp_backoff": test_snoop_backoff();
      "top_snp_before_fill": test_snoop_before_fill();
      "top_snp_backinv_upgrade": test_snoop_backinv_upgrade();
      "top_snp_core_wb_race": test_snoop_core_wb_race();
      "top_snp_wb_credits": test_snoop_wb_credits();
      "top_snp_wb_overtake": test_snoop_wb_overtake();
      "top_snp_set_evict": test_snoop_set_evict();
      "top_snp_random", "top_snp_random_seed2": test_snoop_random();
      "top_snp_reset": test_snoop_reset();
      "top_retry_starvation": test_retry_starvation();
      "top_random_footprint": test_random_footprint();
      "top_snp_wb_full": test_snoop_wb_full();
      "top_snp_worker_slot": test_snoop_worker_slot();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
