// Core bus-functional model with a private MESI cache

module sp_top_core_bfm
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
#(
    parameter int NODE = 0,
    parameter int CORE = 0
) (
    input logic clk,
    input logic rst,
    input logic active,

    output logic       req_valid,
    output core_op_e   req_op,
    output core_txn_t  req_txn,
    output line_addr_t req_addr,
    input  logic       req_credit,

    output logic             wdata_valid,
    output core_wdata_kind_e wdata_kind,
    output core_txn_t        wdata_txn,
    output logic             wdata_beat,
    output beat_data_t       wdata_data,
    output logic             wdata_poison,
    input  logic             wdata_credit,

    output logic         rsp_valid,
    output core_rsp_op_e rsp_op,
    output core_txn_t    rsp_txn,
    output state_e       rsp_state,
    output logic         rsp_has_data,
    input  logic         rsp_credit,

    input  logic         snp_valid,
    input  core_snp_op_e snp_op,
    input  core_snp_id_t snp_id,
    input  line_addr_t   snp_addr,
    output logic         snp_credit,

    input logic            fill_valid,
    input core_fill_kind_e fill_kind,
    input core_txn_t       fill_txn,
    input logic            fill_beat,
    input state_e          fill_state,
    input logic            fill_error,
    input logic            fill_poison,
    input beat_data_t      fill_data
);

  localparam int SLOT = NODE * NUM_CORES + CORE;
  localparam int TXNS = CORE_MAX_OUTSTANDING;

  typedef struct {
    core_wdata_kind_e kind;
    core_txn_t        txn;
    logic             beat;
    beat_data_t       data;
    logic             poison;
  } beat_t;

  typedef struct {
    core_rsp_op_e op;
    core_txn_t    txn;
    state_e       state;
    logic         has_data;
    longint       due;
    line_addr_t   addr;
  } response_t;

  typedef struct {
    core_snp_op_e op;
    core_snp_id_t id;
    line_addr_t   addr;
    longint       due;
  } snoop_t;

  // Private cache
  state_e line_state[line_addr_t];
  line_data_t line_data[line_addr_t];
  poison_t line_poison[line_addr_t];

  // Outstanding requests by transaction number
  bit txn_busy[TXNS];
  bit txn_filled[TXNS];
  bit txn_acked[TXNS];
  core_op_e txn_op[TXNS];
  line_addr_t txn_addr[TXNS];
  longint txn_edge[TXNS];
  int line_txn[line_addr_t];

  // WbDirty data kept until the completion
  line_data_t wb_data[line_addr_t];
  poison_t wb_poison[line_addr_t];
  bit wb_given[line_addr_t];

  // Lines filled and not yet acknowledged, and when the last acknowledgment left
  bit fill_unacked[line_addr_t];
  longint ack_edge[line_addr_t];

  // Channel queues
  beat_t wb_beats[$];
  beat_t snoop_beats[$];
  response_t responses[$];
  snoop_t snoop_buffer[$];
  int snoop_beats_left[int];
  bit snoop_answered[int];

  // Credits
  int req_credits;
  int wdata_credits;
  int wdata_credits_held;
  int rsp_credits;
  int node_snoop_credits;
  int snoop_credits_owed;

  // Fill in progress
  bit fill_open;
  core_txn_t fill_open_txn;
  state_e fill_open_state;
  logic fill_open_error;
  beat_data_t fill_open_data;
  logic fill_open_poison;

  longint edge_count;
  bit was_active;
  bit first_request_done;
  bit request_sent;

  logic req_valid_q;
  logic wdata_valid_q;
  logic rsp_valid_q;

  // No transfer leaves while the port is inactive
  assign req_valid   = req_valid_q && active;
  assign wdata_valid = wdata_valid_q && active;
  assign rsp_valid   = rsp_valid_q && active;

  function automatic state_e state_of(line_addr_t addr);
    return line_state.exists(addr) ? line_state[addr] : STATE_I;
  endfunction

  function automatic poison_t poison_of(line_addr_t addr);
    return line_poison.exists(addr) ? line_poison[addr] : '0;
  endfunction

  function automatic bit line_busy(line_addr_t addr);
    return line_txn.exists(addr);
  endfunction

  function automatic int free_txn();
    for (int t = 0; t < TXNS; t++) if (!txn_busy[t]) return t;
    return -1;
  endfunction

  function automatic void set_line(line_addr_t addr, state_e state);
    if (state == STATE_I) begin
      line_state.delete(addr);
      line_data.delete(addr);
      line_poison.delete(addr);
    end else begin
      line_state[addr] = state;
    end
  endfunction

  function automatic int delay_up_to(int limit);
    if (bp_phase != PHASE_RANDOM || limit <= 0) return 0;
    return $urandom_range(limit, 0);
  endfunction

  function automatic void bfm_error(string message);
    tb_error($sformatf("%s: %s", slot_name(SLOT), message));
  endfunction

  // Drop every transaction, line and credit
  function automatic void clear_all();
    line_state.delete();
    line_data.delete();
    line_poison.delete();
    line_txn.delete();
    wb_data.delete();
    wb_poison.delete();
    wb_given.delete();
    fill_unacked.delete();
    ack_edge.delete();
    wb_beats.delete();
    snoop_beats.delete();
    responses.delete();
    snoop_buffer.delete();
    snoop_beats_left.delete();
    snoop_answered.delete();
    for (int t = 0; t < TXNS; t++) begin
      txn_busy[t]   = 0;
      txn_filled[t] = 0;
      txn_acked[t]  = 0;
    end
    req_credits = 0;
    wdata_credits = 0;
    wdata_credits_held = 0;
    rsp_credits = 0;
    node_snoop_credits = 0;
    snoop_credits_owed = 0;
    fill_open = 0;
    was_active = 0;
    first_request_done = 0;
    outstanding[SLOT] = 0;
    snoops_open[SLOT] = 0;
  endfunction

  function automatic void clear_credits();
    req_credits = 0;
    wdata_credits = 0;
    wdata_credits_held = 0;
    rsp_credits = 0;
    node_snoop_credits = 0;
    snoop_credits_owed = 0;
  endfunction

  // The cache-off flush took every line, so a queued command that needs a line the core no longer
  // holds, with no read of that line queued ahead of it, is dropped and counted as skipped
  function automatic void drop_flushed_commands();
    bit fetched[line_addr_t];
    cmd_t kept[$];
    foreach (cmd_q[SLOT][i]) begin
      cmd_t command = cmd_q[SLOT][i];
      bit needs_line = command.kind inside {CMD_STORE, CMD_LOAD, CMD_UPGRADE, CMD_WB_DIRTY,
                                            CMD_EVICT_CLEAN};
      if (command.kind inside {CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_READ, CMD_RAW})
        fetched[command.addr] = 1;
      if (needs_line && !fetched.exists(command.addr) && state_of(command.addr) == STATE_I) begin
        commands_skipped[SLOT]++;
        $display("[%0d] %s: directed command %0d for line %h dropped, the cache-off flush took the line",
                 cycle, slot_name(SLOT), command.kind, command.addr);
        continue;
      end
      kept.push_back(command);
    end
    cmd_q[SLOT] = kept;
  endfunction

  // Cache off ends every request still kept at the port, and the cores must hold nothing by then
  function automatic void drop_open_requests();
    for (int t = 0; t < TXNS; t++) begin
      line_addr_t addr = txn_addr[t];
      if (!txn_busy[t]) continue;
      if (txn_acked[t]) begin
        retire(t);
        continue;
      end
      if (txn_filled[t]) begin
        bfm_error($sformatf("core_active fell before the fill of line %h was acknowledged", addr));
        retire(t);
        continue;
      end
      requests_dropped[SLOT]++;
      if (txn_op[t] == CORE_WB_DIRTY && !wb_given[addr])
        bfm_error($sformatf("WbDirty of line %h dropped with the only copy of its data", addr));
      wb_data.delete(addr);
      wb_poison.delete(addr);
      wb_given.delete(addr);

      // A directed command waiting for this fill has its request sent again
      if (cmd_q[SLOT].size() != 0 && cmd_q[SLOT][0].addr == addr && txn_op[t] != CORE_WB_DIRTY) begin
        if (cmd_q[SLOT][0].kind == CMD_LOAD) cmd_q[SLOT][0].kind = CMD_READ;
        else
          cmd_q[SLOT].push_front('{kind: txn_op[t] == CORE_RD_SHARED ? CMD_RD_SHARED : CMD_RD_UNIQUE,
                                   addr: addr, raw_op: 3'd0});
      end
      if (verbose)
        $display("[%0d] %s request txn %0d for line %h dropped", cycle, slot_name(SLOT), t, addr);
      retire(t);
    end
    drop_flushed_commands();
    if (snoops_open[SLOT] != 0)
      bfm_error($sformatf("%0d snoops still open when core_active fell", snoops_open[SLOT]));
    foreach (line_state[addr]) begin
      bfm_error($sformatf("still holds line %h in %s when core_active fell", addr, state_name(
                line_state[addr])));
      break;
    end
    responses.delete();
    snoop_buffer.delete();
    wb_beats.delete();
    snoop_beats.delete();
    snoop_beats_left.delete();
    snoop_answered.delete();
    snoops_open[SLOT] = 0;
    first_request_done = 0;
  endfunction

  // Count credit pulses, which are spendable from the next cycle
  function automatic void take_credits();
    if (req_credit) begin
      req_credits++;
      if (first_credit_cycle[SLOT] == 0) first_credit_cycle[SLOT] = cycle;
      if (req_credits > CORE_CREDITS) bfm_error("more than 4 request credits");
    end
    // Keep returned write data credits aside while a test holds them
    if (wdata_credit) begin
      if (wdata_credit_hold[SLOT]) wdata_credits_held++;
      else wdata_credits++;
      if (wdata_credits + wdata_credits_held > CORE_CREDITS)
        bfm_error("more than 4 write data credits");
    end
    if (!wdata_credit_hold[SLOT]) begin
      wdata_credits += wdata_credits_held;
      wdata_credits_held = 0;
    end
    if (rsp_credit) begin
      rsp_credits++;
      if (rsp_credits > CORE_CREDITS) bfm_error("more than 4 response credits");
    end
  endfunction

  function automatic bit op_allows(core_op_e op, core_fill_kind_e kind, state_e state);
    case (op)
      CORE_RD_SHARED: return kind == CORE_FILL_DATA && state != STATE_I;
      CORE_RD_UNIQUE: return kind == CORE_FILL_DATA && (state == STATE_E || state == STATE_M);
      CORE_UPGRADE:
      return (kind == CORE_FILL_DATA || kind == CORE_FILL_GRANT) &&
          (state == STATE_E || state == STATE_M);
      default: return 0;
    endcase
  endfunction

  function automatic void retire(int txn);
    line_txn.delete(txn_addr[txn]);
    txn_busy[txn]   = 0;
    txn_filled[txn] = 0;
    txn_acked[txn]  = 0;
    outstanding[SLOT]--;
  endfunction

  // Data or grant fill complete: check it, take the line and queue the acknowledgment
  function automatic void finish_fill(int txn, core_fill_kind_e kind, state_e state, logic error,
                                      line_data_t data, poison_t poison);
    line_addr_t addr = txn_addr[txn];
    if (!op_allows(txn_op[txn], kind, state))
      bfm_error($sformatf(
                "txn %0d (op %0d, line %h) completed by fill kind %0d in %s",
                txn,
                txn_op[txn],
                addr,
                kind,
                state_name(
                    state
                )
                ));
    last_fill_poison[SLOT] = poison;
    last_fill_error[SLOT]  = error;
    if (error) begin
      error_fills[SLOT]++;
      if (expected_errors[SLOT] > 0) expected_errors[SLOT]--;
      else bfm_error($sformatf("fill for line %h has its error flag set", addr));
      poison = '1;
    end
    ref_model.fill(SLOT, addr, kind, state, data, poison);
    if (kind == CORE_FILL_DATA) begin
      line_data[addr]   = data;
      line_poison[addr] = poison;
      fills_done[SLOT]++;
      last_fill_cycle[SLOT] = cycle;
    end else begin
      if (state_of(addr) != STATE_S)
        bfm_error($sformatf(
                  "grant for line %h, which the core holds in %s", addr, state_name(state_of(addr))
                  ));
      grants_done[SLOT]++;
    end
    set_line(addr, state);
    last_fill_state[SLOT] = state;
    last_fill_kind[SLOT] = kind;
    txn_filled[txn] = 1;
    fill_unacked[addr] = 1;
    responses.push_back(
        '{op: CORE_RSP_FILL_ACK, txn: core_txn_t'(txn), state: STATE_I, has_data: 1'b0,
        due: edge_count + longint'(delay_up_to(ack_delay_max[SLOT])), addr: addr});
  endfunction

  // Latency from the cycle the request was seen valid to the first fill transfer
  function automatic void record_latency(int txn);
    int latency = int'(edge_count - txn_edge[txn] - 1);
    last_latency[SLOT] = latency;
    latency_sum[SLOT] += longint'(latency);
    latency_count[SLOT]++;
    if (latency_count[SLOT] == 1 || latency < latency_min[SLOT]) latency_min[SLOT] = latency;
    if (latency > latency_max[SLOT]) latency_max[SLOT] = latency;
  endfunction

  function automatic bit txn_ok(core_txn_t txn, string what);
    if (!txn_busy[txn] || txn_filled[txn]) begin
      bfm_error($sformatf("%s for txn %0d, which has no request waiting", what, txn));
      return 0;
    end
    return 1;
  endfunction

  // Fill channel
  function automatic void take_fill();
    if (!fill_valid) begin
      if (fill_open) bfm_error("data fill beat 1 did not follow beat 0");
      fill_open = 0;
      return;
    end
    progress_cycle = cycle;
    fill_beats[SLOT]++;
    if (fill_kind == CORE_FILL_DATA) data_beats[SLOT]++;
    if (verbose)
      $display(
          "[%0d] %s fill kind %0d txn %0d beat %0d state %s",
          cycle,
          slot_name(
              SLOT
          ),
          fill_kind,
          fill_txn,
          fill_beat,
          state_name(
              fill_state
          )
      );
    if (fill_poison && !fill_open && fill_kind != CORE_FILL_DATA)
      bfm_error("poison on a fill without data");
    if (fill_open) begin
      fill_open = 0;
      if (fill_kind != CORE_FILL_DATA || fill_beat != 1'b1 || fill_txn != fill_open_txn ||
          fill_state != fill_open_state || fill_error != fill_open_error) begin
        bfm_error($sformatf(
                  "data fill beat 1 (kind %0d, beat %0d, txn %0d) does not match beat 0",
                  fill_kind,
                  fill_beat,
                  fill_txn
                  ));
        return;
      end
      finish_fill(int'(fill_txn), CORE_FILL_DATA, fill_state, fill_error, {fill_data, fill_open_data
                  }, {fill_poison, fill_open_poison});
      return;
    end
    if (fill_beat != 1'b0) begin
      bfm_error($sformatf("fill kind %0d for txn %0d starts with beat 1", fill_kind, fill_txn));
      return;
    end
    case (fill_kind)
      CORE_FILL_DATA: begin
        if (!txn_ok(fill_txn, "data fill")) return;
        record_latency(int'(fill_txn));
        fill_unacked[txn_addr[fill_txn]] = 1;
        fill_open = 1;
        fill_open_txn = fill_txn;
        fill_open_state = fill_state;
        fill_open_error = fill_error;
        fill_open_data = fill_data;
        fill_open_poison = fill_poison;
      end
      CORE_FILL_GRANT: begin
        if (!txn_ok(fill_txn, "grant")) return;
        record_latency(int'(fill_txn));
        if (fill_data != '0) bfm_error("grant with non-zero data");
        finish_fill(int'(fill_txn), CORE_FILL_GRANT, fill_state, fill_error, '0, '0);
      end
      CORE_FILL_WB_COMP: begin
        line_addr_t addr;
        if (!txn_ok(fill_txn, "writeback completion")) return;
        addr = txn_addr[fill_txn];
        if (txn_op[fill_txn] != CORE_WB_DIRTY)
          bfm_error($sformatf("writeback completion for txn %0d, op %0d", fill_txn, txn_op[fill_txn]
                    ));
        if (fill_error) bfm_error($sformatf("writeback completion for %h has an error", addr));
        wb_data.delete(addr);
        wb_poison.delete(addr);
        wb_given.delete(addr);
        wb_comps_done[SLOT]++;
        last_fill_kind[SLOT] = CORE_FILL_WB_COMP;
        retire(int'(fill_txn));
      end
      default: begin
        if (!txn_ok(fill_txn, "error completion")) return;
        error_fills[SLOT]++;
        last_fill_kind[SLOT] = CORE_FILL_ERROR;
        if (!fill_error) bfm_error("error completion without its error flag");
        if (expected_errors[SLOT] > 0) expected_errors[SLOT]--;
        else
          bfm_error($sformatf(
                    "error completion for txn %0d (op %0d, line %h)",
                    fill_txn,
                    txn_op[fill_txn],
                    txn_addr[fill_txn]
                    ));
        // Undo a WbDirty, which then had no effect
        if (txn_op[fill_txn] == CORE_WB_DIRTY && !wb_given[txn_addr[fill_txn]]) begin
          line_addr_t addr = txn_addr[fill_txn];
          line_data[addr]   = wb_data[addr];
          line_poison[addr] = wb_poison[addr];
          set_line(addr, STATE_M);
          ref_model.set_state(addr, SLOT, STATE_M);
        end
        retire(int'(fill_txn));
      end
    endcase
  endfunction

  // Snoop channel
  function automatic void take_snoop();
    if (!snp_valid) return;
    progress_cycle = cycle;
    snoops_seen[SLOT]++;
    if (node_snoop_credits == 0) bfm_error("snoop sent without a snoop credit");
    else node_snoop_credits--;
    if (snoop_beats_left.exists(int'(snp_id)))
      bfm_error($sformatf("snoop id %0d reused while outstanding", snp_id));
    if (line_busy(snp_addr) && txn_op[line_txn[snp_addr]] == CORE_UPGRADE)
      snoops_on_upgrade[SLOT]++;
    if (fill_unacked.exists(snp_addr) && fill_unacked[snp_addr])
      bfm_error($sformatf("snoop for line %h before the fill was acknowledged", snp_addr));
    else if (ack_edge.exists(snp_addr) && edge_count < ack_edge[snp_addr] + 1)
      bfm_error($sformatf("snoop for line %h in the cycle of its acknowledgment", snp_addr));
    snoops_open[SLOT]++;
    if (snoops_open[SLOT] > MAX_SNOOPS_AT_CORE)
      bfm_error($sformatf("%0d snoops open at the core", snoops_open[SLOT]));
    if (core_snoop_log_on)
      core_snoop_log.push_back('{cycle: cycle, slot: SLOT, op: snp_op, addr: snp_addr});
    snoop_beats_left[int'(snp_id)] = 0;
    snoop_answered[int'(snp_id)]   = 0;
    snoop_buffer.push_back('{op: snp_op, id: snp_id, addr: snp_addr,
                           due: edge_count + longint'(delay_up_to(snoop_delay_max[SLOT]))});
  endfunction

  function automatic void close_snoop(int id);
    if (snoop_answered[id] && snoop_beats_left[id] == 0) begin
      snoop_beats_left.delete(id);
      snoop_answered.delete(id);
      snoops_open[SLOT]--;
    end
  endfunction

  // Answer the oldest snoop from the current state
  function automatic void answer_snoop();
    snoop_t snoop;
    state_e state;
    state_e next;
    bit with_data = 0;
    line_data_t data = '0;
    poison_t poison = '0;
    if (snoop_buffer.size() == 0 || bp_phase == PHASE_HOLD || snoop_hold[SLOT]) return;
    if (snoop_buffer[0].due > edge_count) return;
    snoop = snoop_buffer.pop_front();
    snoop_credits_owed++;
    state = state_of(snoop.addr);
    next  = STATE_I;
    if (wb_data.exists(snoop.addr) && !wb_given[snoop.addr]) begin
      with_data = 1;
      data = wb_data[snoop.addr];
      poison = wb_poison[snoop.addr];
      wb_given[snoop.addr] = 1;
      snoops_from_wb[SLOT]++;
    end else if (state != STATE_I) begin
      if (snoop.op == CORE_SNP_SHARED && $urandom_range(3, 0) != 0) next = STATE_S;
      if (snoop.op == CORE_SNP_SHARED && snoop_keeps_shared[SLOT]) next = STATE_S;
      if (state == STATE_M) begin
        with_data = 1;
        data = line_data[snoop.addr];
        poison = poison_of(snoop.addr);
      end
    end
    if (with_data && state == STATE_I)
      ref_model.note(snoop.addr, $sformatf("%s answers from its pending WbDirty", slot_name(SLOT)));
    ref_model.snoop_answer(SLOT, snoop.addr, snoop.op, next, with_data, data, poison);
    if (next == STATE_I) set_line(snoop.addr, STATE_I);
    else line_state[snoop.addr] = next;
    responses.push_back('{op: CORE_RSP_SNOOP, txn: core_txn_t'(snoop.id), state: next,
                        has_data: with_data, due: edge_count, addr: snoop.addr});
    if (with_data) begin
      snoop_beats_left[int'(snoop.id)] = BEATS_PER_LINE;
      for (int beat = 0; beat < BEATS_PER_LINE; beat++)
      snoop_beats.push_back('{kind: CORE_WDATA_SNOOP, txn: core_txn_t'(snoop.id), beat: beat[0],
                            data: data[beat*BEAT_BITS+:BEAT_BITS], poison: poison[beat]});
    end
  endfunction

  // Response channel, one per cycle
  function automatic void send_response();
    int chosen = -1;
    if (rsp_credits == 0) return;
    if (bp_phase == PHASE_RANDOM && $urandom_range(3, 0) == 0) return;
    foreach (responses[i]) begin
      if (responses[i].op == CORE_RSP_FILL_ACK && bp_phase == PHASE_HOLD) continue;
      if (responses[i].op == CORE_RSP_FILL_ACK && ack_hold[SLOT]) continue;
      if (responses[i].due <= edge_count) begin
        chosen = i;
        break;
      end
    end
    if (chosen < 0) return;
    rsp_credits--;
    rsp_valid_q <= 1'b1;
    rsp_op <= responses[chosen].op;
    rsp_txn <= responses[chosen].txn;
    rsp_state <= responses[chosen].state;
    rsp_has_data <= responses[chosen].has_data;
    if (responses[chosen].op == CORE_RSP_FILL_ACK) begin
      fill_unacked.delete(responses[chosen].addr);
      ack_edge[responses[chosen].addr] = edge_count;
      last_ack_cycle[SLOT] = cycle;
      txn_acked[int'(responses[chosen].txn)] = 1;
    end else begin
      snoop_answered[int'(responses[chosen].txn)] = 1;
      close_snoop(int'(responses[chosen].txn));
    end
    responses.delete(chosen);
  endfunction

  // Write data channel, snoop beats need no credit
  function automatic void send_wdata();
    bit use_snoop;
    beat_t beat;
    bit wb_ready = wb_beats.size() != 0 && wdata_credits > 0 && bp_phase != PHASE_HOLD;
    if (bp_phase == PHASE_RANDOM && $urandom_range(3, 0) == 0) return;
    if (snoop_beats.size() == 0 && !wb_ready) return;
    use_snoop = snoop_beats.size() != 0 && (!wb_ready || $urandom_range(1, 0) == 1);
    if (use_snoop) begin
      if (wdata_credits == 0 && wb_beats.size() != 0) snoop_beats_no_credit[SLOT]++;
      beat = snoop_beats.pop_front();
      snoop_beats_left[int'(beat.txn)]--;
      close_snoop(int'(beat.txn));
      if (beat.poison) poisoned_snoop_beats[SLOT]++;
    end else begin
      beat = wb_beats.pop_front();
      wdata_credits--;
      if (beat.poison) poisoned_wb_beats[SLOT]++;
    end
    wdata_beats[SLOT]++;
    wdata_valid_q <= 1'b1;
    wdata_kind <= beat.kind;
    wdata_txn <= beat.txn;
    wdata_beat <= beat.beat;
    wdata_data <= beat.data;
    wdata_poison <= beat.poison;
  endfunction

  // Send one request on the channel, which carries one request a cycle
  function automatic void send_request(core_op_e op, line_addr_t addr, logic [2:0] raw_op);
    int txn = 0;
    if (request_sent) bfm_error($sformatf("second request in one cycle, line %h", addr));
    request_sent = 1;
    if (op != CORE_EVICT_CLEAN) begin
      txn = free_txn();
      txn_busy[txn] = 1;
      txn_filled[txn] = 0;
      txn_op[txn] = op;
      txn_addr[txn] = addr;
      txn_edge[txn] = edge_count;
      line_txn[addr] = txn;
      outstanding[SLOT]++;
    end
    req_credits--;
    requests_sent[SLOT]++;
    if (!first_request_done) begin
      first_request_done = 1;
      first_request_cycle[SLOT] = cycle;
    end
    req_valid_q <= 1'b1;
    req_op <= (raw_op != '0) ? core_op_e'(raw_op) : op;
    req_txn <= core_txn_t'(txn);
    req_addr <= addr;
    case (op)
      CORE_WB_DIRTY: begin
        wb_data[addr]   = line_data[addr];
        wb_poison[addr] = poison_of(addr);
        wb_given[addr]  = 0;
        ref_model.writeback(SLOT, addr, line_data[addr], wb_poison[addr]);
        set_line(addr, STATE_I);
        for (int beat = 0; beat < BEATS_PER_LINE; beat++)
        wb_beats.push_back('{kind: CORE_WDATA_WB, txn: core_txn_t'(txn), beat: beat[0],
                           data: wb_data[addr][beat*BEAT_BITS+:BEAT_BITS],
                           poison: wb_poison[addr][beat]});
      end
      CORE_EVICT_CLEAN: begin
        ref_model.drop(SLOT, addr, "EvictClean");
        set_line(addr, STATE_I);
      end
      default: ;
    endcase
    if (verbose)
      $display("[%0d] %s sends op %0d txn %0d line %h", cycle, slot_name(SLOT), op, txn, addr);
  endfunction

  function automatic void do_store(line_addr_t addr);
    int word = $urandom_range(WORDS_PER_LINE - 1, 0);
    logic [WORD_BITS-1:0] value = store_word(NODE, CORE);
    if (store_word_set[SLOT]) word = store_word_index[SLOT];
    ref_model.store(SLOT, addr, word, value);

    // Keep the beat's poison, because the store leaves its other bytes as they were
    line_data[addr][word*WORD_BITS+:WORD_BITS] = value;
    line_state[addr] = STATE_M;
    stores_done[SLOT]++;
  endfunction

  function automatic void do_load(line_addr_t addr);
    ref_model.load(SLOT, addr, line_data[addr], poison_of(addr));
    loads_done[SLOT]++;
  endfunction

  // Whether a request can leave now
  function automatic bit can_send(core_op_e op, line_addr_t addr);
    if (request_sent || req_credits == 0 || line_busy(addr)) return 0;
    if (op != CORE_EVICT_CLEAN && free_txn() < 0) return 0;
    return 1;
  endfunction

  function automatic core_op_e op_of(cmd_kind_e kind);
    case (kind)
      CMD_RD_SHARED: return CORE_RD_SHARED;
      CMD_RD_UNIQUE: return CORE_RD_UNIQUE;
      CMD_UPGRADE: return CORE_UPGRADE;
      CMD_WB_DIRTY: return CORE_WB_DIRTY;
      default: return CORE_EVICT_CLEAN;
    endcase
  endfunction

  // Run the next directed command when it can go
  function automatic bit run_command();
    cmd_t   command;
    state_e state;
    if (cmd_q[SLOT].size() == 0) return 0;
    command = cmd_q[SLOT][0];
    state   = state_of(command.addr);

    // Read from the private copy, or fetch the line first
    if (command.kind == CMD_READ) begin
      if (line_busy(command.addr) && !txn_filled[line_txn[command.addr]]) return 0;
      if (state != STATE_I) begin
        do_load(command.addr);
        void'(cmd_q[SLOT].pop_front());
        return 1;
      end
      if (!can_send(CORE_RD_SHARED, command.addr)) return 0;
      send_request(CORE_RD_SHARED, command.addr, 3'd0);
      cmd_q[SLOT][0].kind = CMD_LOAD;
      return 1;
    end

    case (command.kind)
      CMD_STORE, CMD_LOAD, CMD_DROP: begin
        if (line_busy(command.addr) && !txn_filled[line_txn[command.addr]]) return 0;
        if (command.kind == CMD_STORE) begin
          if ((state != STATE_E && state != STATE_M) && skip_illegal[SLOT]) begin
            commands_skipped[SLOT]++;
          end else if (state != STATE_E && state != STATE_M) begin
            bfm_error($sformatf(
                      "directed store to line %h held in %s", command.addr, state_name(state)));
          end else do_store(command.addr);
        end else if (command.kind == CMD_LOAD) begin
          if (state == STATE_I)
            bfm_error($sformatf("directed load from line %h, which is not held", command.addr));
          else do_load(command.addr);
        end else if (state == STATE_S || state == STATE_E) begin
          ref_model.drop(SLOT, command.addr, "silent drop");
          set_line(command.addr, STATE_I);
        end
        void'(cmd_q[SLOT].pop_front());
        return 1;
      end
      default: begin
        core_op_e op = op_of(command.kind);
        if (command.kind == CMD_RAW) op = CORE_RD_SHARED;
        if (!can_send(op, command.addr)) return 0;
        if (command.kind != CMD_RAW) begin
          bit legal = 1;
          case (command.kind)
            CMD_RD_SHARED, CMD_RD_UNIQUE: legal = state == STATE_I;
            CMD_UPGRADE: legal = state == STATE_S;
            CMD_WB_DIRTY: legal = state == STATE_M;
            default: legal = state == STATE_S || state == STATE_E;
          endcase
          if (!legal && skip_illegal[SLOT]) begin
            commands_skipped[SLOT]++;
            void'(cmd_q[SLOT].pop_front());
            return 0;
          end
          if (!legal) begin
            bfm_error($sformatf(
                      "directed command %0d for line %h held in %s",
                      command.kind,
                      command.addr,
                      state_name(
                          state
                      )
                      ));
            void'(cmd_q[SLOT].pop_front());
            return 0;
          end
        end
        send_request(op, command.addr, command.kind == CMD_RAW ? command.raw_op : 3'd0);
        void'(cmd_q[SLOT].pop_front());
        return 1;
      end
    endcase
  endfunction

  function automatic action_e pick_action(state_e state);
    int total = 0;
    int draw;
    action_e choices[$];
    case (state)
      STATE_I: choices = '{ACT_RD_SHARED, ACT_RD_UNIQUE};
      STATE_S: choices = '{ACT_UPGRADE, ACT_EVICT_CLEAN, ACT_LOAD, ACT_DROP};
      STATE_E: choices = '{ACT_STORE, ACT_LOAD, ACT_EVICT_CLEAN, ACT_DROP};
      default: choices = '{ACT_STORE, ACT_LOAD, ACT_WB_DIRTY};
    endcase
    foreach (choices[i]) total += weight[SLOT][choices[i]];
    if (total == 0) return NUM_ACTIONS;
    draw = $urandom_range(total - 1, 0);
    foreach (choices[i]) begin
      if (draw < weight[SLOT][choices[i]]) return choices[i];
      draw -= weight[SLOT][choices[i]];
    end
    return NUM_ACTIONS;
  endfunction

  // One random action on a line of the pool
  function automatic void run_random();
    line_addr_t addr;
    state_e state;
    action_e action;
    if (pool[SLOT].size() == 0) return;
    if ($urandom_range(99, 0) >= random_rate[SLOT]) return;
    addr   = pool[SLOT][$urandom_range(pool[SLOT].size()-1, 0)];
    state  = state_of(addr);
    action = pick_action(state);
    if (line_busy(addr) && !(action == ACT_LOAD || action == ACT_STORE)) return;
    if (line_busy(addr) && !txn_filled[line_txn[addr]]) return;
    case (action)
      ACT_RD_SHARED: if (can_send(CORE_RD_SHARED, addr)) send_request(CORE_RD_SHARED, addr, 3'd0);
      ACT_RD_UNIQUE: if (can_send(CORE_RD_UNIQUE, addr)) send_request(CORE_RD_UNIQUE, addr, 3'd0);
      ACT_UPGRADE: if (can_send(CORE_UPGRADE, addr)) send_request(CORE_UPGRADE, addr, 3'd0);
      ACT_WB_DIRTY: if (can_send(CORE_WB_DIRTY, addr)) send_request(CORE_WB_DIRTY, addr, 3'd0);
      ACT_EVICT_CLEAN:
      if (can_send(CORE_EVICT_CLEAN, addr)) send_request(CORE_EVICT_CLEAN, addr, 3'd0);
      ACT_STORE: do_store(addr);
      ACT_LOAD: do_load(addr);
      ACT_DROP: begin
        ref_model.drop(SLOT, addr, "silent drop");
        set_line(addr, STATE_I);
      end
      default: ;
    endcase
  endfunction

  // Streaming helpers: drop or write back a line as soon as its fill is acknowledged
  function automatic void run_follow_up();
    foreach (line_state[addr]) begin
      if (line_busy(addr)) continue;
      if (drop_after_fill[SLOT] && line_state[addr] != STATE_M) begin
        ref_model.drop(SLOT, addr, "silent drop");
        set_line(addr, STATE_I);
        return;
      end
      if (store_after_fill[SLOT] && line_state[addr] == STATE_E) begin
        do_store(addr);
        return;
      end
      if (wb_after_store[SLOT] && line_state[addr] == STATE_M && can_send(
              CORE_WB_DIRTY, addr
          )) begin
        send_request(CORE_WB_DIRTY, addr, 3'd0);
        return;
      end
    end
  endfunction

  initial begin
    req_valid_q = 0;
    wdata_valid_q = 0;
    rsp_valid_q = 0;
    snp_credit = 0;
    edge_count = 0;
  end

  always @(posedge clk) begin
    edge_count++;
    request_sent = 0;
    req_valid_q <= 1'b0;
    wdata_valid_q <= 1'b0;
    rsp_valid_q <= 1'b0;
    snp_credit <= 1'b0;
    core_active_seen[SLOT] = active;
    if (rst) begin
      clear_all();
    end else if (!active) begin
      if (was_active) begin
        clear_credits();
        drop_open_requests();
      end
      was_active = 0;
    end else begin
      if (!was_active) begin
        snoop_credits_owed = snoop_credits[SLOT];
        active_rise_cycle[SLOT] = cycle;
        was_active = 1;
      end
      // The number and the line are free from the cycle after the acknowledgment
      for (int t = 0; t < TXNS; t++) if (txn_acked[t]) retire(t);

      take_credits();
      take_fill();
      take_snoop();

      // Return snoop credits one per cycle
      if (snoop_credits_owed > 0) begin
        snoop_credits_owed--;
        node_snoop_credits++;
        snp_credit <= 1'b1;
      end

      answer_snoop();
      send_response();
      send_wdata();

      // Directed commands first, then random traffic and streaming follow-ups
      if (!run_command()) begin
        if (random_on[SLOT]) run_random();
        if (drop_after_fill[SLOT] || store_after_fill[SLOT] || wb_after_store[SLOT])
          run_follow_up();
      end
    end
  end

endmodule
