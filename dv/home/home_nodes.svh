// Node and requester models

function automatic bit chance(int pct);
  return ($urandom_range(99, 0) < pct);
endfunction

function automatic state_e state_of(int node, line_addr_t line);
  return node_state[node].exists(line) ? node_state[node][line] : STATE_I;
endfunction

function automatic void set_state(int node, line_addr_t line, state_e state);
  /*verilator no_inline_task*/
  node_state[node][line] = state;
  check_line_owners(line);
endfunction

function automatic bit wb_pending(int node, line_addr_t line);
  foreach (wb_buffer[node][i]) if (wb_buffer[node][i].line == line) return 1;
  return 0;
endfunction

function automatic bit same_set(line_addr_t a, line_addr_t b);
  return a[SET_KEY_BITS-1:0] == b[SET_KEY_BITS-1:0];
endfunction

// Ways of the line's cache set in use at a node, counting misses in flight
function automatic int ways_used(int node, line_addr_t line);
  /*verilator no_inline_task*/
  int used;
  used = 0;
  foreach (node_state[node][addr]) begin
    if (same_set(addr, line) && node_state[node][addr] != STATE_I) used++;
  end
  foreach (tracker[node][addr]) begin
    if (same_set(addr, line) && state_of(node, addr) == STATE_I) used++;
  end
  return used;
endfunction

function automatic void queue_victim(int node, line_addr_t line);
  /*verilator no_inline_task*/
  victim_queue[node].push_back(line);
  if (victim_queue[node].size() > VICTIM_QUEUE) void'(victim_queue[node].pop_front());
endfunction

// Drop a line from a node: dirty lines to the writeback buffer, clean ones reported or lost
function automatic void evict_line(int node, line_addr_t line, bit allow_self, ref bit has_self,
                                   ref line_addr_t self_victim);
  /*verilator no_inline_task*/
  state_e state;
  state = state_of(node, line);
  if (state == STATE_M) begin
    wb_entry_c entry;
    entry = new();
    entry.line = line;
    entry.data = node_data[node][line];
    entry.poison = node_poison[node][line];
    entry.due = cycle + $urandom_range(wb_delay_max, 0);
    wb_buffer[node].push_back(entry);
  end else if (state != STATE_I && RING_EN) begin
    case (victim_mode[node])
      VICTIM_REPORT: begin
        if (allow_self && !has_self && chance(victim_report_pct)) begin
          has_self = 1;
          self_victim = line;
        end else begin
          queue_victim(node, line);
        end
      end
      VICTIM_QUEUE_ONLY: queue_victim(node, line);
      default: ;
    endcase
  end
  set_state(node, line, STATE_I);
endfunction

// Free a way of the line's set for a miss, if every way is in use
function automatic bit make_room(int node, line_addr_t line, ref bit has_self,
                                 ref line_addr_t self_victim);
  /*verilator no_inline_task*/
  line_addr_t candidates[$];
  line_addr_t victim;
  if (ways_used(node, line) < WAYS) return 1;
  foreach (node_state[node][addr]) begin
    if (!same_set(addr, line) || node_state[node][addr] == STATE_I) continue;
    if (tracker[node].exists(addr)) continue;
    if (node_state[node][addr] == STATE_M && wb_buffer[node].size() >= wb_entries) continue;
    candidates.push_back(addr);
  end
  if (candidates.size() == 0) return 0;
  victim = candidates[$urandom_range(candidates.size()-1, 0)];
  evict_line(node, victim, 1, has_self, self_victim);
  return 1;
endfunction

function automatic request_c new_request(int agent, line_addr_t line, msg_type_e op);
  /*verilator no_inline_task*/
  request_c r;
  int txns;
  int txn;
  txns = (agent >= NUM_NODES) ? IO_TXNS : CACHE_TXNS;
  txn  = -1;
  for (int i = 0; i < txns; i++) begin
    if (by_txn[agent][i] == null) begin
      txn = i;
      break;
    end
  end
  if (txn < 0) return null;
  r = new();
  r.id = ++request_ids;
  r.agent = agent;
  r.line = line;
  r.txn = txn_t'(txn);
  r.op = op;
  r.first_op = op;
  r.state = TRK_SENT;
  r.retry_count = 0;
  r.reserved = 0;
  r.issued = cycle;
  r.sent = -1;
  r.in_home = 0;
  tracker[agent][line] = r;
  by_txn[agent][txn] = r;
  outstanding[agent]++;
  stat_requests++;
  return r;
endfunction

// Build the request header and queue it for the home's request input
function automatic void send_request(request_c r, bit has_self, line_addr_t self_victim);
  /*verilator no_inline_task*/
  message_c m;
  int node;
  bit io;
  node = r.agent % NUM_NODES;
  io = r.agent >= NUM_NODES;
  m = new();
  m.hdr = '0;
  m.hdr.msg_type = r.op;
  m.hdr.src_node = node_id_t'(node);
  m.hdr.dst_node = home;
  m.hdr.requester = agent_of(r.agent);
  m.hdr.txn = r.txn;
  m.hdr.addr = r.line;
  m.hdr.retry_count = retry_count_t'(r.retry_count);
  m.hdr.reserved = r.reserved;
  r.victims.delete();
  if (!io) begin
    m.hdr.wb_count = wb_sent[node];
    r.wb_count = wb_sent[node];
    if (RING_EN) begin
      if (has_self) r.victims.push_back(self_victim);
      while (r.victims.size() < 2 && victim_queue[node].size() > 0)
      r.victims.push_back(victim_queue[node].pop_front());
      if (r.victims.size() > 0) m.hdr.victim0 = '{valid: 1'b1, addr: r.victims[0]};
      if (r.victims.size() > 1) m.hdr.victim1 = '{valid: 1'b1, addr: r.victims[1]};
      stat_victims_sent += r.victims.size();
    end
  end
  if (r.op == MSG_WR_FULL || r.op == MSG_WR_PTL) begin
    m.hdr.has_data = 1'b1;
    m.hdr.poison = r.write_poison;
    m.data = r.write_data;
    if (r.op == MSG_WR_PTL) m.hdr.byte_mask = r.write_mask;
  end
  m.request = r;
  r.state   = TRK_SENT;
  req_queue[r.agent].push_back(m);
endfunction

function automatic void forget_victim(int node, line_addr_t line);
  /*verilator no_inline_task*/
  for (int i = victim_queue[node].size() - 1; i >= 0; i--)
  if (victim_queue[node][i] == line) victim_queue[node].delete(i);
endfunction

function automatic bit cache_busy(int node, line_addr_t line);
  return tracker[node].exists(line) || wb_pending(node, line);
endfunction

// A core write at a node that holds the line writable
function automatic void cache_store(int node, line_addr_t line);
  /*verilator no_inline_task*/
  line_data_t data;
  poison_t poison;
  state_e state;
  state = state_of(node, line);
  if (state != STATE_E && state != STATE_M) return;
  data = random_line();
  poison = node_poison[node].exists(line) ? node_poison[node][line] : '0;
  node_data[node][line] = data;
  node_poison[node][line] = poison;
  set_state(node, line, STATE_M);
  new_version(line, data, poison);
endfunction

// Miss for a read: RdShared from I, nothing on a hit
function automatic request_c cache_read(int node, line_addr_t line);
  /*verilator no_inline_task*/
  request_c r;
  bit has_self;
  line_addr_t self_victim;
  has_self = 0;
  self_victim = '0;
  if (cache_busy(node, line) || state_of(node, line) != STATE_I) return null;
  forget_victim(node, line);
  if (!make_room(node, line, has_self, self_victim)) return null;
  r = new_request(node, line, MSG_RD_SHARED);
  if (r == null) return null;
  send_request(r, has_self, self_victim);
  return r;
endfunction

// Miss for a write: RdUnique from I, Upgrade from S, a store from E or M
function automatic request_c cache_write(int node, line_addr_t line);
  /*verilator no_inline_task*/
  request_c r;
  bit has_self;
  line_addr_t self_victim;
  state_e state;
  has_self = 0;
  self_victim = '0;
  if (cache_busy(node, line)) return null;
  state = state_of(node, line);
  if (state == STATE_E || state == STATE_M) begin
    cache_store(node, line);
    return null;
  end
  if (state == STATE_I) begin
    forget_victim(node, line);
    if (!make_room(node, line, has_self, self_victim)) return null;
    r = new_request(node, line, MSG_RD_UNIQUE);
  end else begin
    r = new_request(node, line, MSG_UPGRADE);
  end
  if (r == null) return null;
  r.store_after = 1;
  send_request(r, has_self, self_victim);
  return r;
endfunction

function automatic void cache_evict(int node, line_addr_t line);
  /*verilator no_inline_task*/
  bit has_self;
  line_addr_t self_victim;
  has_self = 0;
  self_victim = '0;
  if (tracker[node].exists(line) || state_of(node, line) == STATE_I) return;
  if (state_of(node, line) == STATE_M && wb_buffer[node].size() >= wb_entries) return;
  evict_line(node, line, 0, has_self, self_victim);
endfunction

function automatic request_c io_read(int node, line_addr_t line);
  /*verilator no_inline_task*/
  request_c r;
  if (tracker[NUM_NODES+node].exists(line)) return null;
  r = new_request(NUM_NODES + node, line, MSG_RD_ONCE);
  if (r == null) return null;
  send_request(r, 0, '0);
  return r;
endfunction

function automatic request_c io_write(int node, line_addr_t line, line_data_t data,
                                      byte_mask_t mask, poison_t poison);
  /*verilator no_inline_task*/
  request_c r;
  if (tracker[NUM_NODES+node].exists(line)) return null;
  r = new_request(NUM_NODES + node, line, (mask == '1) ? MSG_WR_FULL : MSG_WR_PTL);
  if (r == null) return null;
  r.write_data   = data;
  r.write_mask   = mask;
  r.write_poison = poison & beats_touched(mask);
  send_request(r, 0, '0);
  return r;
endfunction

// A request message that no legal agent sends, for the error tests
function automatic request_c raw_request(int agent, msg_type_e op, line_addr_t line);
  /*verilator no_inline_task*/
  request_c r;
  r = new_request(agent, line, op);
  if (r == null) return null;
  r.raw = 1;
  r.expect_error = 1;
  r.write_mask = '1;
  r.write_data = random_line();
  send_request(r, 0, '0);
  return r;
endfunction

function automatic void finish_request(request_c r);
  /*verilator no_inline_task*/
  r.done = 1;
  r.finished = cycle;
  r.state = TRK_NONE;
  if (tracker[r.agent].exists(r.line) && tracker[r.agent][r.line] == r)
    tracker[r.agent].delete(r.line);
  by_txn[r.agent][r.txn] = null;
  outstanding[r.agent]--;
endfunction

// ---------------------------------------------------------------------
// Snoop handler of a node

function automatic void answer_snoop(int node, msg_hdr_t h);
  /*verilator no_inline_task*/
  message_c m;
  state_e state;
  line_addr_t line;
  line = h.addr;
  state = state_of(node, line);
  m = new();
  m.hdr = '0;
  m.hdr.msg_type = MSG_SNP_RSP;
  m.hdr.src_node = node_id_t'(node);
  m.hdr.dst_node = home;
  m.hdr.home_txn = h.home_txn;
  m.hdr.addr = line;
  case (state)
    STATE_I: begin
      m.hdr.state = STATE_I;
      foreach (wb_buffer[node][i]) begin
        if (wb_buffer[node][i].line == line) begin
          m.hdr.has_data = 1'b1;
          m.data = wb_buffer[node][i].data;
          m.hdr.poison = wb_buffer[node][i].poison;
          wb_buffer[node].delete(i);
          break;
        end
      end
    end
    STATE_S, STATE_E: begin
      m.hdr.state = (h.msg_type == MSG_SNP_SHARED) ? STATE_S : STATE_I;
    end
    default: begin
      m.hdr.state = (h.msg_type == MSG_SNP_SHARED) ? STATE_S : STATE_I;
      m.hdr.has_data = 1'b1;
      m.data = node_data[node][line];
      m.hdr.poison = node_poison[node][line];
    end
  endcase
  if (state != STATE_I) set_state(node, line, m.hdr.state);
  rsp_queue[node].push_back(m);
endfunction

function automatic void deliver_snoop(int node, msg_hdr_t h);
  /*verilator no_inline_task*/
  request_c r;
  if (snoop_hold[node]) begin
    held_snoops[node].push_back(h);
    return;
  end
  r = tracker[node].exists(h.addr) ? tracker[node][h.addr] : null;
  if (r != null && (r.state == TRK_SENT || r.state == TRK_FILL)) begin
    if (r.held) fail($sformatf("node %0d holds a second snoop for line %h", node, h.addr));
    r.held = 1;
    r.held_hdr = h;
    stat_held_snoops++;
    return;
  end
  answer_snoop(node, h);
endfunction

function automatic void release_snoops(int node);
  /*verilator no_inline_task*/
  snoop_hold[node] = 0;
  while (held_snoops[node].size() > 0) deliver_snoop(node, held_snoops[node].pop_front());
endfunction

// ---------------------------------------------------------------------
// Answers arriving at a requester

function automatic void deliver_answer(int agent, message_c m);
  /*verilator no_inline_task*/
  request_c r;
  int node;
  node = agent % NUM_NODES;
  r = m.request;
  if (r == null || r.done) return;
  case (m.hdr.msg_type)
    MSG_RETRY: begin
      r.state = TRK_BACKOFF;
      r.reserved = m.hdr.reserved;
      r.timer = int'(cfg.retry_backoff) + 1;
      if (r.held) begin
        r.held = 0;
        answer_snoop(node, r.held_hdr);
      end
    end
    MSG_DATA: begin
      if (agent >= NUM_NODES || r.expect_error) begin
        finish_request(r);
      end else begin
        node_data[node][r.line]   = m.data;
        node_poison[node][r.line] = m.hdr.poison;
        set_state(node, r.line, m.hdr.state);
        r.state = TRK_FILL;
        r.timer = $urandom_range(fill_delay_max, 0);
      end
    end
    MSG_GRANT_E: begin
      if (state_of(node, r.line) != STATE_S)
        fail($sformatf(
             "GrantE for line %h reached node %0d in state %s",
             r.line,
             node,
             state_name(
                 state_of(node, r.line)
             )
             ));
      else if (node_data[node][r.line] != line_of(r.line).current().data)
        fail($sformatf("GrantE for line %h to node %0d, whose copy is stale", r.line, node));
      set_state(node, r.line, STATE_E);
      r.state = TRK_FILL;
      r.timer = $urandom_range(fill_delay_max, 0);
    end
    default: begin
      if (r.held) begin
        r.held = 0;
        answer_snoop(node, r.held_hdr);
      end
      finish_request(r);
    end
  endcase
endfunction

// The core's fill acknowledgment ends the fill, and a held snoop is answered from the new state
function automatic void complete_fill(request_c r);
  /*verilator no_inline_task*/
  int node;
  node = r.agent % NUM_NODES;
  if (r.store_after) cache_store(node, r.line);
  if (r.held) begin
    r.held = 0;
    answer_snoop(node, r.held_hdr);
  end
  finish_request(r);
endfunction

function automatic void resend(request_c r);
  /*verilator no_inline_task*/
  int node;
  node = r.agent % NUM_NODES;
  if (r.retry_count < 15) r.retry_count++;
  if (r.agent < NUM_NODES && r.op == MSG_UPGRADE && state_of(node, r.line) == STATE_I)
    r.op = MSG_RD_UNIQUE;
  send_request(r, 0, '0);
endfunction

// A WB may not run 128 or more ahead of an unanswered request's count
function automatic bit wb_allowed(int node);
  /*verilator no_inline_task*/
  wb_count_t next;
  next = wb_sent[node] + 1'b1;
  foreach (tracker[node][addr]) begin
    if (tracker[node][addr].state == TRK_SENT &&
          wb_count_t'(next - tracker[node][addr].wb_count) >= wb_count_t'(WB_WINDOW))
      return 0;
  end
  return 1;
endfunction

function automatic void send_wb(int node, int index);
  /*verilator no_inline_task*/
  message_c  m;
  wb_entry_c entry;
  entry = wb_buffer[node][index];
  wb_buffer[node].delete(index);
  wb_sent[node]++;
  m = new();
  m.hdr = '0;
  m.hdr.msg_type = MSG_WB;
  m.hdr.src_node = node_id_t'(node);
  m.hdr.dst_node = home;
  m.hdr.addr = entry.line;
  m.hdr.wb_count = wb_sent[node];
  m.hdr.has_data = 1'b1;
  m.hdr.poison = entry.poison;
  m.data = entry.data;
  rsp_queue[node].push_back(m);
  if (!wb_on_way.exists(entry.line)) wb_on_way[entry.line] = 0;
  wb_on_way[entry.line]++;
endfunction

// Timers of every tracker and writeback buffer
function automatic void tick_nodes();
  /*verilator no_inline_task*/
  request_c due_resends[$];
  for (int agent = 0; agent < AGENTS; agent++) begin
    foreach (tracker[agent][addr]) begin
      request_c r;
      r = tracker[agent][addr];
      if (r.state == TRK_FILL) begin
        if (r.timer > 0) r.timer--;
        else due_resends.push_back(r);
      end else if (r.state == TRK_BACKOFF) begin
        if (r.timer > 0) r.timer--;
        else due_resends.push_back(r);
      end
    end
  end

  // Reserved resends go ahead of the others
  foreach (due_resends[i]) begin
    if (due_resends[i].state == TRK_FILL) complete_fill(due_resends[i]);
    else if (due_resends[i].reserved && !req_hold[due_resends[i].agent]) resend(due_resends[i]);
  end
  foreach (due_resends[i]) begin
    if (due_resends[i].state == TRK_BACKOFF && !due_resends[i].reserved &&
          !req_hold[due_resends[i].agent])
      resend(due_resends[i]);
  end

  for (int node = 0; node < NUM_NODES; node++) begin
    if (wb_hold[node] || wb_buffer[node].size() == 0) continue;
    if (wb_buffer[node][0].due <= cycle && wb_allowed(node)) send_wb(node, 0);
  end
endfunction

// ---------------------------------------------------------------------
// Random traffic

function automatic line_addr_t pick_line();
  /*verilator no_inline_task*/
  if (hot_pool.size() > 0 && chance(traffic_hot_pct))
    return hot_pool[$urandom_range(hot_pool.size()-1, 0)];
  return pool[$urandom_range(pool.size()-1, 0)];
endfunction

function automatic byte_mask_t random_mask();
  /*verilator no_inline_task*/
  byte_mask_t mask;
  case ($urandom_range(
      3, 0
  ))
    0: mask = {{32{1'b0}}, {32{1'b1}}};
    1: mask = {{32{1'b1}}, {32{1'b0}}};
    default: mask = {$urandom(), $urandom()};
  endcase
  if (mask == '0 || mask == '1) mask[0] = !mask[0];
  return mask;
endfunction

function automatic void traffic();
  /*verilator no_inline_task*/
  bit fill;
  if (!traffic_on || pool.size() == 0) return;

  // Offer every request the agents can hold while the home's buffers fill
  fill = phase == PHASE_FILL;
  for (int node = 0; node < NUM_NODES; node++) begin
    line_addr_t line;
    int roll;
    if (!traffic_nodes[node]) continue;
    if (outstanding[node] >= (fill ? CACHE_TXNS : traffic_max_outstanding)) continue;
    if (!fill && !chance(traffic_pct)) continue;
    line = pick_line();
    roll = $urandom_range(99, 0);
    if (roll < 40) void'(cache_read(node, line));
    else if (roll < 70) void'(cache_write(node, line));
    else if (roll < 80) cache_store(node, line);
    else cache_evict(node, line);
  end
  for (int node = 0; node < NUM_NODES; node++) begin
    line_addr_t line;
    int roll;
    poison_t poison;
    if (!traffic_io_nodes[node] || outstanding[NUM_NODES+node] >= (fill ? IO_TXNS : 4)) continue;
    if (!fill && !chance(traffic_io_pct)) continue;
    line   = pick_line();
    roll   = $urandom_range(99, 0);
    poison = chance(traffic_io_poison_pct) ? poison_t'($urandom_range(3, 1)) : '0;
    if (roll < 50) void'(io_read(node, line));
    else if (roll < 75) void'(io_write(node, line, random_line(), '1, poison));
    else void'(io_write(node, line, random_line(), random_mask(), poison));
  end
endfunction
