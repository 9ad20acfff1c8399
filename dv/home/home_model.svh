// Home reference model and its checks

// ---------------------------------------------------------------------
// Run state and reporting

function automatic void fail(string text);
  /*verilator no_inline_task*/
  errors++;
  if (errors == 1) first_error = text;
  if (errors <= 30) $display("[%0d] ERROR: %s", cycle, text);
endfunction

function automatic void note(string text);
  if (!quiet_log) $display("[%0d] %s", cycle, text);
endfunction

// ---------------------------------------------------------------------
// Lines and their values in the home's order

// The memory behind a ring home is dense: its channel address drops the home bits
function automatic line_addr_t memory_line(line_addr_t line);
  if (!RING_EN) return line;
  return {2'b00, line[LINE_ADDR_BITS-1:HOME_LSB+NODE_BITS], line[HOME_LSB-1:0]};
endfunction

function automatic line_data_t memory_data(line_addr_t line);
  return u_memory.peek_data(memory_line(line));
endfunction

function automatic poison_t memory_poison(line_addr_t line);
  return u_memory.peek_poison(memory_line(line));
endfunction

function automatic line_c line_of(line_addr_t line);
  /*verilator no_inline_task*/
  if (!lines.exists(line)) lines[line] = new(line, init_line(memory_line(line)));
  return lines[line];
endfunction

function automatic void new_version(line_addr_t line, line_data_t data, poison_t poison);
  /*verilator no_inline_task*/
  line_c l;
  version_c v;
  l = line_of(line);
  v = new();
  v.data = data;
  v.poison = poison;
  v.start = cycle;
  v.id = ++version_count;
  l.versions.push_back(v);
  if (l.versions.size() > 64) void'(l.versions.pop_front());
endfunction

// A value qualifies if it was the line's latest at some cycle from 'from' to now
function automatic bit value_in_window(line_c l, longint from, line_data_t data, poison_t poison);
  /*verilator no_inline_task*/
  for (int i = l.versions.size() - 1; i >= 0; i--) begin
    longint ends;
    ends = (i == l.versions.size() - 1) ? cycle + 1 : l.versions[i+1].start;
    if (ends <= from && i != l.versions.size() - 1) break;
    if (l.versions[i].data == data && l.versions[i].poison == poison) return 1;
  end
  return 0;
endfunction

// ---------------------------------------------------------------------
// Requests, reservations and expected error reports

function automatic void expect_error(err_kind_e kind, line_addr_t addr, int limit);
  /*verilator no_inline_task*/
  expected_error_t e;
  e.kind = kind;
  e.addr = addr;
  e.deadline = cycle + limit;
  e.seen = 0;
  e.seen_at = 0;
  expected_errors.push_back(e);
endfunction

function automatic void error_report(string port, err_report_t report);
  /*verilator no_inline_task*/
  foreach (expected_errors[i]) begin
    if (!expected_errors[i].seen && expected_errors[i].kind == report.kind &&
          expected_errors[i].addr == report.addr) begin
      expected_errors[i].seen = 1;
      expected_errors[i].seen_at = cycle;
      note($sformatf("%s reports error %s at line %h", port, report.kind.name(), report.addr));
      return;
    end
  end

  // The home and the memory port may both log one memory error
  foreach (expected_errors[i]) begin
    if (expected_errors[i].seen && expected_errors[i].kind == report.kind &&
          expected_errors[i].addr == report.addr && cycle - expected_errors[i].seen_at < 200)
      return;
  end
  if (unexpected_errors_allowed > 0) begin
    unexpected_errors_allowed--;
    return;
  end
  fail($sformatf("%s reports unexpected error %s at line %h", port, report.kind.name(), report.addr
       ));
endfunction

function automatic void check_expected_errors(bit final_check);
  /*verilator no_inline_task*/
  for (int i = expected_errors.size() - 1; i >= 0; i--) begin
    if (expected_errors[i].seen) begin
      if (cycle - expected_errors[i].seen_at > 400) expected_errors.delete(i);
    end else if (final_check || cycle > expected_errors[i].deadline) begin
      fail($sformatf(
           "no %s error reported for line %h",
           expected_errors[i].kind.name(),
           expected_errors[i].addr
           ));
      expected_errors.delete(i);
    end
  end
endfunction

// ---------------------------------------------------------------------
// Filter view updates from events that the home may apply at any time

function automatic void model_wb_received(int node, line_addr_t line);
  /*verilator no_inline_task*/
  line_c l;
  l = line_of(line);
  l.cert &= ~(1 << node);
  if (l.owners[node]) l.owners |= (1 << OWNER_NONE);
  l.wb_window |= (1 << node);
endfunction

function automatic void model_victim_received(int node, line_addr_t line);
  /*verilator no_inline_task*/
  line_c l;
  l = line_of(line);
  l.cert &= ~(1 << node);
  if (l.owners[node]) l.owners |= (1 << OWNER_NONE);
endfunction

// ---------------------------------------------------------------------
// Snoops as they leave the home

// A request's own snoops leave no earlier than its decision plus two cycles
localparam int DECIDE_TO_OUTPUT = 6;

// A request taken by the home is decided well within this many cycles
localparam int BUSY_MARGIN = 100;

function automatic bit request_could_snoop(line_addr_t line);
  /*verilator no_inline_task*/
  for (int agent = 0; agent < AGENTS; agent++) begin
    if (tracker[agent].exists(
            line
        ) && tracker[agent][line].in_home && tracker[agent][line].sent + DECIDE_TO_OUTPUT <= cycle)
      return 1;
  end
  return 0;
endfunction

function automatic int lines_in_filter_set(line_addr_t line);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (lines[addr]) begin
    if (filter_set_of(addr, SIZE) == filter_set_of(line, SIZE) && lines[addr].may != 0) count++;
  end
  return count;
endfunction

// A line without a valid entry in an unknown set may be held and owned by any node
function automatic bit entry_unknown(line_c l);
  /*verilator no_inline_task*/
  if (!unknown_sets.exists(filter_set_of(l.addr, SIZE))) return 0;
  return l.may == 0 || l.entry_lost;
endfunction

// The home found the line's entry uncorrectable and marked its set unknown
function automatic void model_entry_lost(line_addr_t line);
  /*verilator no_inline_task*/
  line_c l;
  l = line_of(line);
  unknown_sets[filter_set_of(line, SIZE)] = 1;
  l.entry_lost = 1;
  l.may = NODE_MASK;
  l.owners = NODE_MASK | (1 << OWNER_NONE);
endfunction

function automatic void model_snoop(msg_hdr_t h);
  /*verilator no_inline_task*/
  line_c l;
  group_c g;
  int node;
  node = int'(h.dst_node);
  l = line_of(h.addr);
  stat_snoops++;

  if (h.src_node != home) fail($sformatf("snoop with source node %0d", h.src_node));
  if (h.msg_type != MSG_SNP_SHARED && h.msg_type != MSG_SNP_INV)
    fail($sformatf("%s sent on the snoop output", type_name(h.msg_type)));
  if (int'(h.home_txn) >= HOME_TRACKERS)
    fail($sformatf("snoop home_txn %0d out of range", h.home_txn));
  if (RING_EN) begin
    if (home_of(h.addr) != home) fail($sformatf("snoop for line %h of another home", h.addr));
    if (!l.may[node] && !entry_unknown(l))
      fail($sformatf(
           "%s to node %0d for line %h, which the filter cannot show there",
           type_name(
               h.msg_type
           ),
           node,
           h.addr
           ));
  end else if (h.dst_node != home) begin
    fail($sformatf("standalone home snooped node %0d", h.dst_node));
  end

  // Count snoops to nodes that hold nothing for the line
  if (node_state[node].exists(h.addr) ? node_state[node][h.addr] == STATE_I : 1) begin
    if (!tracker[node].exists(h.addr) && !wb_pending(node, h.addr)) begin
      stat_stale_snoops++;
      l.stale_snoops++;
    end
  end

  // Join the transaction whose snoops are still open, or start a group
  g = null;
  if (l.groups.size() > 0) begin
    group_c last;
    last = l.groups[l.groups.size()-1];
    if (!last.consumed && last.responded != last.nodes) g = last;
    else if (!last.consumed && last.eviction && last.home_txn == h.home_txn && !last.nodes[node])
      g = last;
  end
  if (g != null) begin
    if (g.home_txn != h.home_txn)
      fail($sformatf(
           "line %h snooped by home trackers %0d and %0d at once", h.addr, g.home_txn, h.home_txn));
    if (g.nodes[node])
      fail($sformatf("node %0d snooped twice for line %h in one transaction", node, h.addr));
    else if (g.nodes >= (1 << node))
      fail($sformatf(
           "snoops of line %h not sent lowest node first (node %0d after %s)",
           h.addr,
           node,
           mask_name(
               g.nodes
           )
           ));
  end else begin
    g = new();
    g.line = h.addr;
    g.home_txn = h.home_txn;
    g.first = cycle;
    g.eviction = !request_could_snoop(h.addr);
    l.groups.push_back(g);
    if (g.eviction) begin
      stat_evictions++;
      note($sformatf(
           "filter eviction of line %h (set %0d holds %0d lines)",
           h.addr,
           filter_set_of(
               h.addr, SIZE
           ),
           lines_in_filter_set(
               h.addr
           )
           ));
      if (!RING_EN) fail($sformatf("standalone home snooped line %h with no request", h.addr));
      else if (lines_in_filter_set(h.addr) < FILTER_WAYS)
        fail($sformatf(
             "filter eviction of line %h while its set holds only %0d lines",
             h.addr,
             lines_in_filter_set(
                 h.addr
             )
             ));
    end
  end
  g.nodes |= (1 << node);
  if (h.msg_type == MSG_SNP_INV) g.inv_nodes |= (1 << node);
  if (g.eviction && h.msg_type != MSG_SNP_INV)
    fail($sformatf("filter eviction of line %h sent SnpShared", h.addr));
endfunction

// An eviction's snoops are all answered: its entry is gone
function automatic void close_eviction(line_c l, group_c g);
  /*verilator no_inline_task*/
  g.consumed = 1;
  if (!g.eviction) begin
    g.eviction = 1;
    stat_evictions++;
    note($sformatf("snoops of line %h with no grant taken as a filter eviction", l.addr));
  end
  if (g.inv_nodes != g.nodes) fail($sformatf("filter eviction of line %h sent SnpShared", l.addr));
  for (int node = 0; node < NUM_NODES; node++) if (g.responded[node]) evicted_node(l, node);
endfunction

// A node invalidated by a filter eviction is no longer shown
function automatic void evicted_node(line_c l, int node);
  /*verilator no_inline_task*/
  l.may &= ~(1 << node);
  l.cert &= ~(1 << node);
  if (l.owners[node]) l.owners = (l.owners & ~(1 << node)) | (1 << OWNER_NONE);
endfunction

function automatic void model_snoop_response(int node, msg_hdr_t h);
  /*verilator no_inline_task*/
  line_c l;
  l = line_of(h.addr);
  for (int i = l.groups.size() - 1; i >= 0; i--) begin
    group_c g;
    g = l.groups[i];
    if (g.nodes[node] && !g.responded[node]) begin
      g.responded |= (1 << node);
      g.last_response = cycle;
      if (h.state == STATE_S) g.answered_s |= (1 << node);
      if (h.has_data) g.answered_data |= (1 << node);
      if (g.eviction) evicted_node(l, node);
      return;
    end
  end
endfunction

// ---------------------------------------------------------------------
// Memory port traffic from the home

function automatic void model_mem_read(line_addr_t line, int id);
  /*verilator no_inline_task*/
  stat_mem_reads++;
  if (id >= HOME_TRACKERS) fail($sformatf("memory read ID %0d is not a home tracker", id));
  if (RING_EN && home_of(line) != home)
    fail($sformatf("memory read of line %h of another home", line));
  if (wb_on_way.exists(line) && wb_on_way[line] > 0)
    fail($sformatf("memory read of line %h while a WB for it is on its way to the home", line));
endfunction

function automatic void model_mem_write(line_addr_t line, line_data_t data, byte_mask_t mask,
                                        poison_t poison);
  /*verilator no_inline_task*/
  line_c l;
  version_c current;
  poison_t touched;
  l = line_of(line);
  current = l.current();
  touched = beats_touched(mask);
  stat_mem_writes++;
  last_mem_write[line] = cycle;
  if (mask == '0) fail($sformatf("memory write of line %h with no byte enabled", line));

  // Writing the latest value back is always allowed
  if (masked_equal(data, current.data, mask) && (poison & touched) == (current.poison & touched))
    return;

  // Otherwise it must be the result of an I/O write on that line
  for (int agent = NUM_NODES; agent < AGENTS; agent++) begin
    foreach (tracker[agent][addr]) begin
      request_c r;
      line_data_t merged;
      poison_t merged_poison;
      bit poison_ok;
      r = tracker[agent][addr];
      if (addr != line || !r.in_home || r.write_seen) continue;
      if (r.op != MSG_WR_FULL && r.op != MSG_WR_PTL) continue;
      merged = merge_bytes(current.data, r.write_data, r.write_mask);
      merged_poison = merge_poison(current.poison, r.write_poison, r.write_mask);
      if (!masked_equal(data, merged, mask)) continue;
      poison_ok = 1;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        if (touched[beat] && poison[beat] != merged_poison[beat] &&
              !(mask == r.write_mask && poison[beat] == r.write_poison[beat]))
          poison_ok = 0;
      end
      if (!poison_ok) fail($sformatf("memory write of line %h carries poison %b", line, poison));
      r.write_seen = 1;
      new_version(line, merged, merged_poison);
      return;
    end
  end
  fail($sformatf("memory write of line %h with data that is not its latest value", line));
endfunction

// ---------------------------------------------------------------------
// Answers to requesters

function automatic void check_answer_header(request_c r, msg_hdr_t h);
  /*verilator no_inline_task*/
  if (h.src_node != home) fail($sformatf("answer with source node %0d", h.src_node));
  if (h.dst_node != agent_of(r.agent).node)
    fail($sformatf("answer to %s with destination node %0d", agent_name(r.agent), h.dst_node));
  if (h.addr != r.line)
    fail($sformatf(
         "%s to %s txn %0d carries line %h, request was for %h",
         type_name(
             h.msg_type
         ),
         agent_name(
             r.agent
         ),
         r.txn,
         h.addr,
         r.line
         ));
  if (h.has_data != (h.msg_type == MSG_DATA))
    fail($sformatf("%s with has_data %0b", type_name(h.msg_type), h.has_data));
  if (h.msg_type == MSG_GRANT_E && h.state != STATE_E) fail("GrantE without state E");
endfunction

function automatic void model_retry(request_c r, msg_hdr_t h);
  /*verilator no_inline_task*/
  line_c l;
  int agent;
  l = line_of(r.line);
  agent = r.agent;
  stat_retries++;
  r.retries++;
  if (h.reserved) begin
    stat_reserved_retries++;
    if (!r.reserved && r.retry_count < int'(cfg.retry_limit))
      fail($sformatf(
           "reserved Retry to %s for %s line %h with retry count %0d",
           agent_name(
               agent
           ),
           type_name(
               r.op
           ),
           r.line,
           r.retry_count
           ));
    if (reservation_of[agent] != null && reservation_of[agent] != r) begin
      // The first reservation must have been used by an accepted request already
      reservation_of[agent].reservation_passed = 1;
      drop_reservation(reservation_of[agent]);
    end
    if (reservation_of[agent] != r) begin
      reservation_c v;
      v = new();
      v.request = r;
      v.taken = cycle;
      v.grants_seen = 0;
      v.bound = 1 + l.reservations.size();
      l.reservations.push_back(v);
      reservation_of[agent] = r;
      note($sformatf(
           "reservation for %s %s line %h, bound %0d transactions",
           agent_name(
               agent
           ),
           type_name(
               r.op
           ),
           r.line,
           v.bound
           ));
    end
    if (unreserved_since[agent] != 0 && r.sent < unreserved_since[agent])
      unreserved_since[agent] = 0;
  end else begin
    if (r.reserved)
      fail($sformatf(
           "Retry without reserved to the reserved request of %s line %h", agent_name(agent), r.line
           ));
    if (r.retry_count >= int'(cfg.retry_limit) && reservation_of[agent] == null &&
          unreserved_since[agent] == 0)
      unreserved_since[agent] = cycle;
  end
  if (r.reservation_passed)
    fail($sformatf(
         "request of %s line %h retried after its reservation passed to another",
         agent_name(
             agent
         ),
         r.line
         ));
endfunction

function automatic void drop_reservation(request_c r);
  /*verilator no_inline_task*/
  line_c l;
  l = line_of(r.line);
  foreach (l.reservations[i]) begin
    if (l.reservations[i].request == r) begin
      l.reservations.delete(i);
      break;
    end
  end
  if (reservation_of[r.agent] == r) reservation_of[r.agent] = null;
endfunction

// Reservations of a line see every grant on it
function automatic void count_reservation_grants(line_c l, request_c r);
  /*verilator no_inline_task*/
  if (reservation_of[r.agent] == r) begin
    if (l.reservations.size() > 0 && l.reservations[0].request != r)
      fail($sformatf(
           "reservation of %s on line %h granted ahead of older reservation of %s",
           agent_name(
               r.agent
           ),
           l.addr,
           agent_name(
               l.reservations[0].request.agent
           )
           ));
    foreach (l.reservations[i]) begin
      if (l.reservations[i].request == r &&
            l.reservations[i].grants_seen > stat_max_reservation_wait)
        stat_max_reservation_wait = l.reservations[i].grants_seen;
    end
    drop_reservation(r);
  end
  foreach (l.reservations[i]) begin
    l.reservations[i].grants_seen++;
    if (l.reservations[i].grants_seen > l.reservations[i].bound)
      fail($sformatf(
           "reserved request of %s on line %h passed by %0d transactions, bound %0d",
           agent_name(
               l.reservations[i].request.agent
           ),
           l.addr,
           l.reservations[i].grants_seen,
           l.reservations[i].bound
           ));
  end
endfunction

// Pick this transaction's snoops out of the line's open groups
function automatic group_c take_groups(line_c l, request_c r, longint first_valid);
  /*verilator no_inline_task*/
  group_c mine;
  mine = null;
  for (int i = l.groups.size() - 1; i >= 0; i--) begin
    group_c g;
    g = l.groups[i];
    if (g.consumed || g.eviction || g.first >= first_valid || g.first < r.sent + DECIDE_TO_OUTPUT)
      continue;
    if (mine == null) begin
      mine = g;
      g.consumed = 1;
    end else if (g.home_txn == mine.home_txn) begin
      mine.nodes |= g.nodes;
      mine.inv_nodes |= g.inv_nodes;
      mine.responded |= g.responded;
      mine.answered_s |= g.answered_s;
      mine.answered_data |= g.answered_data;
      if (g.last_response > mine.last_response) mine.last_response = g.last_response;
      g.consumed = 1;
    end
  end

  // Anything older with no grant was a filter eviction
  foreach (l.groups[i]) begin
    if (!l.groups[i].consumed && l.groups[i].first < first_valid) begin
      if (l.groups[i].responded != l.groups[i].nodes)
        fail($sformatf(
             "line %h granted while snoops of an earlier transaction are unanswered", l.addr));
      if (!l.groups[i].eviction) close_eviction(l, l.groups[i]);
      else l.groups[i].consumed = 1;
    end
  end
  for (int i = l.groups.size() - 1; i >= 0; i--) if (l.groups[i].consumed) l.groups.delete(i);
  return mine;
endfunction

function automatic void check_data_value(request_c r, line_c l, msg_hdr_t h, line_data_t data);
  /*verilator no_inline_task*/
  if (h.error) begin
    if (l.read_error_cycle < r.sent)
      fail($sformatf("Data with error for line %h with no memory read error", r.line));
    if (h.poison != '1) fail($sformatf("Data with error for line %h not poisoned", r.line));
    return;
  end
  // No node can write the line between the decision and the answer, so the answer carries the
  // value that is the latest when it appears
  if (data != l.current().data || h.poison != l.current().poison)
    fail($sformatf(
         "Data %s to %s line %h is not the latest value in the home's order%s%s",
         state_name(
             h.state
         ),
         agent_name(
             r.agent
         ),
         r.line,
         (data == l.current().data) ? " (poison differs)" : "",
         value_in_window(
             l, r.sent, data, h.poison
         ) ? ", but it was the latest after the request arrived" : ""
         ));
endfunction

// A snoop set seen by one grant
typedef struct {
  int nodes;
  int inv;
  int answered_s;
  int answered_data;
} snoops_t;

// What is wrong with a grant from a filter view the home may hold, or "" if the table allows it
function automatic string grant_problem(request_c r, msg_hdr_t h, int may, int cert, int owners,
                                        int wb_window, snoops_t s);
  /*verilator no_inline_task*/
  int node;
  bit io;
  int others;
  int shr;
  bit none_ok;
  string what;
  node = r.agent % NUM_NODES;
  io = r.agent >= NUM_NODES;
  others = io ? NODE_MASK : (NODE_MASK & ~(1 << node));
  shr = s.nodes & ~s.inv;
  none_ok = owners[OWNER_NONE];
  what = $sformatf("%s %s line %h", agent_name(r.agent), type_name(r.op), r.line);

  if (!RING_EN) return standalone_problem(r, h, s, wb_window, what);
  if (!io && s.nodes[node]) return $sformatf("%s snooped the requester's own node", what);

  // Unknown set: every node but a cache requester's own is snooped as a possible owner
  if (entry_unknown(line_of(r.line))) begin
    bit shared_read;
    shared_read = r.op == MSG_RD_SHARED || r.op == MSG_RD_ONCE;
    if (s.nodes != others)
      return $sformatf(
          "%s in an unknown set snooped %s, expected %s",
          what,
          mask_name(
              s.nodes
          ),
          mask_name(
              others
          )
      );
    if (shared_read ? s.inv != 0 : s.inv != s.nodes)
      return $sformatf(
          "%s in an unknown set sent %s to %s",
          what,
          shared_read ? "SnpInv" : "SnpShared",
          mask_name(
              shared_read ? s.inv : shr
          )
      );
    if (h.msg_type != ((r.op == MSG_WR_FULL || r.op == MSG_WR_PTL) ? MSG_COMP : MSG_DATA))
      return $sformatf("%s in an unknown set answered %s", what, type_name(h.msg_type));
    case (r.op)
      MSG_WR_FULL, MSG_WR_PTL: ;
      MSG_RD_SHARED:
      if (h.state != (s.answered_s != 0 ? STATE_S : STATE_E))
        return $sformatf(
            "%s in an unknown set granted %s after S answers from %s",
            what,
            state_name(
                h.state
            ),
            mask_name(
                s.answered_s
            )
        );
      MSG_RD_ONCE:
      if (h.state != STATE_I) return $sformatf("%s granted %s", what, state_name(h.state));
      default:
      if (!(h.state == STATE_E ||
            (h.state == STATE_M && (s.answered_data != 0 || wb_window[node]))))
        return $sformatf(
            "%s in an unknown set granted %s (dirty answers %s, WB from %s)",
            what,
            state_name(
                h.state
            ),
            mask_name(
                s.answered_data
            ),
            mask_name(
                wb_window
            )
        );
    endcase
    return "";
  end

  case (r.op)
    MSG_RD_SHARED: begin
      if (s.inv != 0) return $sformatf("%s sent SnpInv", what);
      if (h.msg_type != MSG_DATA) return $sformatf("%s answered %s", what, type_name(h.msg_type));
      if (s.nodes != 0) begin
        int owner;
        owner = lowest_node(s.nodes);
        if ($countones(s.nodes) > 1) return $sformatf("%s snooped %s", what, mask_name(s.nodes));
        if (!owners[owner])
          return $sformatf("%s snooped node %0d, which cannot own the line", what, owner);
        if (h.state != (s.answered_s[owner] ? STATE_S : STATE_E))
          return $sformatf(
              "%s granted %s after the owner answered %s",
              what,
              state_name(
                  h.state
              ),
              s.answered_s[owner] ? "S" : "I"
          );
      end else begin
        bit allow_e;
        bit allow_s;
        if (!none_ok && !owners[node])
          return $sformatf("%s did not snoop the owner (possible owners %b)", what, owners);
        allow_e = owners[node] || (none_ok && (cert & others) == 0);
        allow_s = none_ok && (may & others) != 0;
        if (!((h.state == STATE_E && allow_e) || (h.state == STATE_S && allow_s)))
          return $sformatf(
              "%s granted %s with sharers possible %s, certain %s",
              what,
              state_name(
                  h.state
              ),
              mask_name(
                  may & others
              ),
              mask_name(
                  cert & others
              )
          );
      end
    end

    MSG_RD_UNIQUE, MSG_UPGRADE: begin
      if (shr != 0) return $sformatf("%s sent SnpShared", what);
      if (h.msg_type == MSG_GRANT_E) begin
        if (r.op != MSG_UPGRADE) return $sformatf("%s answered GrantE", what);
        if (!none_ok) return $sformatf("%s answered GrantE while a node may own the line", what);
        if (!may[node])
          return $sformatf("%s answered GrantE, the filter cannot show the requester", what);
        if ((cert & others & ~s.nodes) != 0)
          return $sformatf(
              "%s did not invalidate sharer(s) %s", what, mask_name(cert & others & ~s.nodes)
          );
      end else if (h.msg_type == MSG_DATA) begin
        bit allow_e;
        bit allow_m;
        bit path;
        allow_e = 0;
        allow_m = 0;
        path = 0;
        if (r.op == MSG_UPGRADE && owners == (1 << OWNER_NONE) && cert[node])
          return $sformatf("%s from a sharer answered with Data instead of GrantE", what);
        if ($countones(s.nodes) == 1 && owners[lowest_node(s.nodes)]) begin
          int owner;
          owner = lowest_node(s.nodes);
          path  = 1;
          if (s.answered_data[owner]) allow_m = 1;
          else begin
            allow_e = 1;
            if (wb_window[owner]) allow_m = 1;
          end
        end
        if (none_ok && (cert & others & ~s.nodes) == 0) begin
          path = 1;
          allow_e = 1;
          if (s.answered_data != 0) allow_m = 1;
        end
        if (owners[node] && s.nodes == 0) begin
          path = 1;
          allow_e = 1;
          if (wb_window[node]) allow_m = 1;
        end
        if (!path)
          return $sformatf(
              "%s snooped %s with owners %b, sharers possible %s, certain %s",
              what,
              mask_name(
                  s.nodes
              ),
              owners,
              mask_name(
                  may
              ),
              mask_name(
                  cert
              )
          );
        if (!((h.state == STATE_E && allow_e) || (h.state == STATE_M && allow_m)))
          return $sformatf(
              "%s granted %s (snooped %s, dirty answers %s, WB from %s)",
              what,
              state_name(
                  h.state
              ),
              mask_name(
                  s.nodes
              ),
              mask_name(
                  s.answered_data
              ),
              mask_name(
                  wb_window
              )
          );
      end else begin
        return $sformatf("%s answered %s", what, type_name(h.msg_type));
      end
    end

    MSG_RD_ONCE: begin
      if (s.inv != 0) return $sformatf("%s sent SnpInv", what);
      if (h.msg_type != MSG_DATA || h.state != STATE_I)
        return $sformatf("%s answered %s %s", what, type_name(h.msg_type), state_name(h.state));
      if (s.nodes != 0) begin
        if ($countones(s.nodes) > 1 || !owners[lowest_node(s.nodes)])
          return $sformatf("%s snooped %s with owners %b", what, mask_name(s.nodes), owners);
      end else if (!none_ok) begin
        return $sformatf("%s did not snoop the owner (possible owners %b)", what, owners);
      end
    end

    default: begin
      if (shr != 0) return $sformatf("%s sent SnpShared", what);
      if (h.msg_type != MSG_COMP) return $sformatf("%s answered %s", what, type_name(h.msg_type));
      if ((cert & ~s.nodes) != 0)
        return $sformatf("%s did not invalidate holder(s) %s", what, mask_name(cert & ~s.nodes));
    end
  endcase
  return "";
endfunction

// Standalone home: the cache may own every line and is never snooped for itself
function automatic string standalone_problem(request_c r, msg_hdr_t h, snoops_t s, int wb_window,
                                             string what);
  /*verilator no_inline_task*/
  if (r.agent < NUM_NODES) begin
    if (s.nodes != 0) return $sformatf("%s snooped the cache for its own request", what);
    case (r.op)
      MSG_RD_SHARED:
      if (h.msg_type != MSG_DATA || h.state != STATE_E)
        return $sformatf(
            "%s answered %s %s, expected Data E", what, type_name(h.msg_type), state_name(h.state)
        );
      MSG_RD_UNIQUE:
      if (h.msg_type != MSG_DATA ||
          !(h.state == STATE_E || (h.state == STATE_M && wb_window[int'(home)])))
        return $sformatf("%s answered %s %s", what, type_name(h.msg_type), state_name(h.state));
      MSG_UPGRADE:
      if (h.msg_type != MSG_GRANT_E)
        return $sformatf("%s answered %s, expected GrantE", what, type_name(h.msg_type));
      default: return $sformatf("%s answered %s", what, type_name(h.msg_type));
    endcase
  end else begin
    if (s.nodes != (1 << int'(home)))
      return $sformatf("%s snooped %s, expected the cache", what, mask_name(s.nodes));
    if (r.op == MSG_RD_ONCE) begin
      if (s.inv != 0) return $sformatf("%s sent SnpInv", what);
      if (h.msg_type != MSG_DATA || h.state != STATE_I)
        return $sformatf("%s answered %s %s", what, type_name(h.msg_type), state_name(h.state));
    end else begin
      if (s.inv != s.nodes) return $sformatf("%s sent SnpShared", what);
      if (h.msg_type != MSG_COMP) return $sformatf("%s answered %s", what, type_name(h.msg_type));
    end
  end
  return "";
endfunction

// The grant must be one that the home table allows from some filter state the home can hold
function automatic void model_grant(request_c r, msg_hdr_t h, line_data_t data,
                                    longint first_valid);
  /*verilator no_inline_task*/
  line_c l;
  group_c g;
  snoops_t s;
  int node;
  bit io;
  bit exclusive;
  string what;
  string problem;

  l = line_of(r.line);
  node = r.agent % NUM_NODES;
  io = r.agent >= NUM_NODES;
  what = $sformatf("%s %s line %h", agent_name(r.agent), type_name(r.op), r.line);
  stat_grants++;

  g = take_groups(l, r, first_valid);
  s = '{default: 0};
  if (g != null) s = '{g.nodes, g.inv_nodes, g.answered_s, g.answered_data};
  problem = grant_problem(r, h, l.may, l.cert, l.owners, l.wb_window, s);

  // Invalidations that fit no row may be a filter eviction that ended before the decision
  if (problem != "" && g != null && g.inv_nodes == g.nodes && g.responded == g.nodes) begin
    int may;
    int cert;
    int owners;
    snoops_t none;
    may = l.may & ~g.nodes;
    cert = l.cert & ~g.nodes;
    owners = l.owners;
    for (int other = 0; other < NUM_NODES; other++) begin
      if (g.nodes[other] && owners[other]) owners = (owners & ~(1 << other)) | (1 << OWNER_NONE);
    end
    none = '{default: 0};
    if (grant_problem(r, h, may, cert, owners, l.wb_window, none) == "") begin
      close_eviction(l, g);
      s = none;
      problem = "";
    end
  end
  if (problem != "") fail(problem);

  r.snooped = s.nodes;
  r.snooped_inv = s.inv;
  r.answered_s = s.answered_s;
  r.answered_data = s.answered_data;
  if (s.nodes != 0 && (g.responded != g.nodes || g.last_response >= first_valid))
    fail($sformatf(
         "%s answered before every snoop response (snooped %s, answered %s)",
         what,
         mask_name(
             s.nodes
         ),
         mask_name(
             g.responded
         )
         ));

  if (h.msg_type == MSG_DATA) check_data_value(r, l, h, data);

  // A request that arrived while the last transaction was visibly in progress, and stayed so long
  // after, was decided on a busy line and must have been retried
  if (l.busy_from >= 0 && l.busy_from + 2 <= r.sent && l.last_grant >= r.sent + BUSY_MARGIN)
    fail($sformatf(
         "%s was not retried, although the transaction before it was busy for %0d cycles after it arrived",
         what,
         l.last_grant - r.sent
         ));
  l.busy_from = (s.nodes != 0) ? g.first : -1;

  // Writes are ordered once their memory write is queued
  if (r.op == MSG_WR_FULL || r.op == MSG_WR_PTL) begin
    if (h.error) fail($sformatf("%s completed with error", what));
    if (!last_mem_write.exists(
            r.line
        ) || last_mem_write[r.line] < r.sent || last_mem_write[r.line] >= first_valid)
      fail($sformatf("%s completed before its memory write was queued", what));
    if (!r.write_seen) begin
      version_c current;
      current = l.current();
      new_version(r.line, merge_bytes(current.data, r.write_data, r.write_mask), merge_poison(
                  current.poison, r.write_poison, r.write_mask));
      r.write_seen = 1;
    end
  end

  // Every other node has let go before an exclusive grant
  exclusive = (h.msg_type == MSG_GRANT_E) ||
      (h.msg_type == MSG_DATA && (h.state == STATE_E || h.state == STATE_M));
  for (int other = 0; other < NUM_NODES; other++) begin
    state_e held;
    if (other == node && !io) continue;
    held = node_state[other].exists(r.line) ? node_state[other][r.line] : STATE_I;
    if (exclusive && held != STATE_I)
      fail($sformatf(
           "%s granted %s while node %0d holds the line in %s and was not invalidated",
           what,
           (h.msg_type == MSG_GRANT_E) ? "GrantE" : state_name(
               h.state
           ),
           other,
           state_name(
               held
           )
           ));
    if (h.msg_type == MSG_DATA && h.state == STATE_S && (held == STATE_E || held == STATE_M))
      fail($sformatf(
           "%s granted S while node %0d holds the line in %s", what, other, state_name(held)));
  end

  // Filter view after the transaction
  if (RING_EN) begin
    l.entry_lost = 0;
    if (exclusive) begin
      l.may = 1 << node;
      l.cert = 1 << node;
      l.owners = 1 << node;
    end else if (r.op == MSG_RD_SHARED || r.op == MSG_RD_ONCE) begin
      for (int other = 0; other < NUM_NODES; other++) begin
        if (s.nodes[other] && !s.answered_s[other]) begin
          l.may &= ~(1 << other);
          l.cert &= ~(1 << other);
        end
      end
      if (!io) begin
        l.may |= 1 << node;
        l.cert |= 1 << node;
      end
      if (s.nodes != 0 || !io) l.owners = 1 << OWNER_NONE;
    end else begin
      l.may = 0;
      l.cert = 0;
      l.owners = 1 << OWNER_NONE;
    end
  end
  l.wb_window  = 0;
  l.last_grant = cycle;
  l.grants++;
  count_reservation_grants(l, r);
endfunction

// ---------------------------------------------------------------------
// One writer or many readers across the nodes

function automatic void check_line_owners(line_addr_t line);
  /*verilator no_inline_task*/
  int writers;
  int holders;
  writers = 0;
  holders = 0;
  for (int node = 0; node < NUM_NODES; node++) begin
    if (node_state[node].exists(line) && node_state[node][line] != STATE_I) begin
      holders++;
      if (node_state[node][line] == STATE_E || node_state[node][line] == STATE_M) writers++;
    end
  end
  if (writers > 0 && holders > 1)
    fail($sformatf(
         "line %h has a writer and %0d holders: %s %s %s %s",
         line,
         holders,
         node_view(
             0, line
         ),
         node_view(
             1, line
         ),
         node_view(
             2, line
         ),
         node_view(
             3, line
         )
         ));
endfunction

function automatic string node_view(int node, line_addr_t line);
  /*verilator no_inline_task*/
  return state_name(node_state[node].exists(line) ? node_state[node][line] : STATE_I);
endfunction
