// Core bus-functional model for the core port unit test

module coreport_core_bfm
  import sp_pkg::*;
  import coreport_tb_pkg::*;
#(
    parameter int CORE = 0,
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,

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
    input beat_data_t      fill_data,

    input logic active
);

  typedef struct {
    core_op_e   op;
    core_txn_t  txn;
    line_addr_t addr;
    longint     due;
  } queued_request_t;

  typedef struct {
    core_wdata_kind_e kind;
    core_txn_t        txn;
    logic             beat;
    beat_data_t       data;
    logic             poison;
    longint           due;
  } beat_t;

  typedef struct {
    core_rsp_op_e op;
    core_txn_t    txn;
    state_e       state;
    logic         has_data;
    longint       due;
  } response_t;

  typedef struct {
    core_snp_op_e op;
    core_snp_id_t id;
    line_addr_t   addr;
    longint       due;
  } snoop_t;

  // Credits held
  int              req_credits;
  int              wdata_credits;
  int              rsp_credits;
  int              snoop_grant_left;
  int              snoop_return_owed;
  int              snoops_held_here;

  // Transactions and private cache
  bit              txn_busy          [       TXNS];
  line_addr_t      txn_addr          [       TXNS];
  core_op_e        txn_op            [       TXNS];
  state_e          cache_state       [line_addr_t];
  line_data_t      cache_data        [line_addr_t];
  poison_t         cache_poison      [line_addr_t];
  bit              line_busy         [line_addr_t];
  bit              wb_pending        [line_addr_t];
  line_data_t      beat0_data        [       TXNS];

  // Work queues
  queued_request_t request_queue     [          $];
  beat_t           wb_beats          [          $];
  beat_t           snoop_beats       [          $];
  response_t       responses         [          $];
  snoop_t          snoop_buffer      [          $];
  core_txn_t       acks_sent         [          $];

  function automatic void clear_state();
    req_credits = 0;
    wdata_credits = 0;
    rsp_credits = 0;
    snoop_grant_left = int'(snoop_credits);
    snoop_return_owed = 0;
    snoops_held_here = 0;
    for (int t = 0; t < TXNS; t++) begin
      txn_busy[t] = 0;
    end
    cache_state.delete();
    cache_data.delete();
    cache_poison.delete();
    line_busy.delete();
    wb_pending.delete();
    request_queue.delete();
    wb_beats.delete();
    snoop_beats.delete();
    responses.delete();
    snoop_buffer.delete();
    acks_sent.delete();
  endfunction

  function automatic state_e state_of(line_addr_t addr);
    return cache_state.exists(addr) ? cache_state[addr] : STATE_I;
  endfunction

  function automatic poison_t poison_of(line_addr_t addr);
    return cache_poison.exists(addr) ? cache_poison[addr] : '0;
  endfunction

  function automatic void set_state(line_addr_t addr, state_e state);
    if (state == STATE_I) begin
      cache_state.delete(addr);
    end else begin
      cache_state[addr] = state;
    end
  endfunction

  function automatic int free_txn();
    int start = int'($urandom % TXNS);
    for (int i = 0; i < TXNS; i++) begin
      int t = (start + i) % TXNS;
      if (!txn_busy[t]) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic int bank_index(line_addr_t addr);
    return int'(bank_of(addr, SIZE));
  endfunction

  // Pick a line and an opcode that the core's state allows
  function automatic void generate_request();
    int unsigned percent;
    int unsigned index;
    line_addr_t addr;
    state_e state;
    core_op_e op;
    int txn;
    request_t expected;

    percent = (hot_core >= 0 && hot_core != CORE) ? req_percent / 4 : req_percent;
    if (!traffic_on[CORE] || request_queue.size() != 0 || !chance(percent)) begin
      return;
    end
    index = $urandom % pool_lines;
    addr  = pool_addr(CORE, index);
    if (writeback_first) begin
      for (int i = 0; i < int'(pool_lines); i++) begin
        line_addr_t candidate;
        candidate = pool_addr(CORE, (index + i) % pool_lines);
        if (state_of(candidate) == STATE_M && !line_busy.exists(candidate)) begin
          addr = candidate;
          break;
        end
      end
    end
    if (line_busy.exists(addr)) begin
      return;
    end
    txn   = free_txn();
    state = state_of(addr);

    if (reads_only) begin
      if (state == STATE_M) begin
        op = CORE_WB_DIRTY;
      end else begin
        set_state(addr, STATE_I);
        op = CORE_RD_SHARED;
      end
    end else if (chance(illegal_percent)) begin
      op = core_op_e'(3'd5 + 3'($urandom % 3));
    end else begin
      case (state)
        STATE_I: op = chance(60) ? CORE_RD_SHARED : CORE_RD_UNIQUE;
        STATE_S: begin
          if (chance(evict_percent)) begin
            op = CORE_EVICT_CLEAN;
          end else if (chance(50)) begin
            op = CORE_UPGRADE;
          end else begin
            set_state(addr, STATE_I);
            op = CORE_RD_SHARED;
          end
        end
        STATE_E: begin
          if (chance(evict_percent)) begin
            op = CORE_EVICT_CLEAN;
          end else if (chance(50)) begin
            cache_data[addr] = random_line();
            cache_poison[addr] = chance(poison_percent) ? poison_t'(1 + $urandom % 3) : '0;
            set_state(addr, STATE_M);
            return;
          end else begin
            set_state(addr, STATE_I);
            op = CORE_RD_SHARED;
          end
        end
        default: op = CORE_WB_DIRTY;
      endcase
    end

    if (op == CORE_EVICT_CLEAN) begin
      set_state(addr, STATE_I);
      txn = int'($urandom % TXNS);
    end else if (txn < 0) begin
      return;
    end else begin
      txn_busy[txn] = 1;
      txn_addr[txn] = addr;
      txn_op[txn] = op;
      line_busy[addr] = 1;
    end

    request_queue.push_back('{op: op, txn: core_txn_t'(txn), addr: addr,
                            due: cycle + ((op == CORE_WB_DIRTY) ? longint'($urandom % 4) : 0)});

    // Record what the bank or the port must do with it
    if (op > CORE_EVICT_CLEAN) begin
      fill_expected[CORE][txn] = '{
          kind: CORE_FILL_ERROR,
          state: STATE_I,
          error: 1'b1,
          poison: '0,
          data: '0,
          bank: -1,
          offered: cycle,
          taken: cycle
      };
      fill_expected_valid[CORE][txn] = 1;
      illegal_addr.push_back(addr);
    end else begin
      expected.op   = op;
      expected.txn  = core_txn_t'(txn);
      expected.addr = addr;
      expected.data = (op == CORE_WB_DIRTY) ? cache_data[addr] : '0;
      expected.poison = (op == CORE_WB_DIRTY) ? poison_of(addr) : '0;
      expected.sent = 0;
      expect_at_bank[CORE][bank_index(addr)].push_back(expected);
    end

    if (op == CORE_WB_DIRTY) begin
      wb_pending[addr] = 1;
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        wb_beats.push_back('{kind: CORE_WDATA_WB, txn: core_txn_t'(txn), beat: b[0],
                           data: cache_data[addr][b*BEAT_BITS+:BEAT_BITS],
                           poison: cache_poison.exists(addr) && cache_poison[addr][b], due: 0});
      end
    end
  endfunction

  // Answer a snoop from the private cache
  function automatic void answer_snoop(snoop_t snoop);
    state_e state;
    state_e final_state;
    logic has_data;
    line_data_t data;
    poison_t poison;
    longint due;

    state = state_of(snoop.addr);
    has_data = (state == STATE_M);
    data = has_data ? cache_data[snoop.addr] : '0;
    poison = has_data ? poison_of(snoop.addr) : '0;
    if (snoop.op == CORE_SNP_INV || state == STATE_I || wb_pending.exists(snoop.addr)) begin
      final_state = STATE_I;
    end else begin
      final_state = chance(75) ? STATE_S : STATE_I;
    end
    set_state(snoop.addr, final_state);
    if (has_data && wb_pending.exists(snoop.addr)) begin
      snoop_wb_race++;
    end

    answers[CORE].push_back('{addr: snoop.addr, state: final_state, has_data: has_data,
                            data: data, poison: poison});
    due = cycle + longint'($urandom % (snoop_answer_delay_max + 1));
    responses.push_back('{op: CORE_RSP_SNOOP, txn: core_txn_t'(snoop.id), state: final_state,
                        has_data: has_data, due: due});
    if (has_data) begin
      due = cycle + longint'($urandom % (snoop_answer_delay_max + 1));
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        snoop_beats.push_back('{kind: CORE_WDATA_SNOOP, txn: core_txn_t'(snoop.id), beat: b[0],
                              data: data[b*BEAT_BITS+:BEAT_BITS], poison: poison[b],
                              due: due + b});
      end
    end
  endfunction

  // Check one fill transfer against what the bank offered
  function automatic void take_fill();
    int t;
    fill_t expected;
    line_addr_t addr;

    t = int'(fill_txn);
    addr = txn_addr[t];
    if (!txn_busy[t] || !fill_expected_valid[CORE][t]) begin
      fail($sformatf("core %0d fill for idle transaction %0d", CORE, t));
      return;
    end
    expected = fill_expected[CORE][t];
    if (fill_kind != expected.kind || fill_error != expected.error) begin
      fail($sformatf(
           "core %0d txn %0d fill kind %s error %0d, expected %s %0d",
           CORE,
           t,
           fill_kind.name(),
           fill_error,
           expected.kind.name(),
           expected.error
           ));
      return;
    end

    if (!fill_beat) begin
      longint latency = cycle - expected.offered;
      if (expected.bank >= 0) begin
        if (latency > fill_latency_max) fill_latency_max = latency;
        if (latency < fill_latency_min) fill_latency_min = latency;
      end
    end

    case (fill_kind)
      CORE_FILL_DATA: begin
        if (fill_state != expected.state || fill_poison != expected.poison[fill_beat] ||
            fill_data != expected.data[fill_beat*BEAT_BITS+:BEAT_BITS]) begin
          fail($sformatf("core %0d txn %0d data fill beat %0d differs", CORE, t, fill_beat));
        end
        fill_beats++;
        if (!fill_beat) begin
          fill_out[CORE][addr] = 1;
        end else begin
          set_state(addr, expected.state);
          cache_data[addr] = expected.data;
          cache_poison[addr] = expected.poison;
          fill_expected_valid[CORE][t] = 0;
          responses.push_back('{op: CORE_RSP_FILL_ACK, txn: core_txn_t'(t), state: STATE_I,
                              has_data: 1'b0,
                              due: cycle + longint'($urandom % (ack_delay_max + 1))});
          recent_fill[CORE].push_back(addr);
          if (recent_fill[CORE].size() > 8) void'(recent_fill[CORE].pop_front());
          fills_done++;
        end
      end
      CORE_FILL_GRANT: begin
        if (fill_beat || fill_state != expected.state || fill_data != '0) begin
          fail($sformatf("core %0d txn %0d grant differs", CORE, t));
        end
        fill_out[CORE][addr] = 1;
        set_state(addr, expected.state);
        fill_expected_valid[CORE][t] = 0;
        responses.push_back('{op: CORE_RSP_FILL_ACK, txn: core_txn_t'(t), state: STATE_I,
                            has_data: 1'b0, due: cycle + longint'($urandom % (ack_delay_max + 1))
                            });
        recent_fill[CORE].push_back(addr);
        fills_done++;
      end
      default: begin
        if (fill_beat || fill_state != STATE_I || fill_data != '0) begin
          fail($sformatf("core %0d txn %0d completion fields differ", CORE, t));
        end
        if (fill_kind == CORE_FILL_WB_COMP) begin
          if (txn_op[t] != CORE_WB_DIRTY) begin
            fail($sformatf("core %0d txn %0d writeback completion for %s", CORE, t, txn_op[t].name()
                 ));
          end
          wb_pending.delete(addr);
          set_state(addr, STATE_I);
          wb_done++;
        end else if (txn_op[t] > CORE_EVICT_CLEAN) begin
          illegal_done++;
        end
        fill_expected_valid[CORE][t] = 0;
        txn_busy[t] = 0;
        line_busy.delete(addr);
      end
    endcase
  endfunction

  // Cycle behaviour
  always @(posedge clk) begin
    req_valid   <= 1'b0;
    wdata_valid <= 1'b0;
    rsp_valid   <= 1'b0;
    snp_credit  <= 1'b0;

    if (rst || !active) begin
      clear_state();
      if (rst && junk_in_reset) begin
        req_valid   <= 1'($urandom);
        req_op      <= core_op_e'($urandom % 5);
        req_txn     <= core_txn_t'($urandom);
        req_addr    <= pool_addr(CORE, $urandom % pool_lines);
        wdata_valid <= 1'($urandom);
        wdata_kind  <= core_wdata_kind_e'($urandom % 2);
        wdata_poison <= 1'($urandom);
        wdata_beat  <= 1'($urandom);
        rsp_valid   <= 1'($urandom);
        rsp_op      <= core_rsp_op_e'($urandom % 2);
        rsp_txn     <= core_txn_t'($urandom);
      end
    end else begin
      // Credit pulses of the cycle just ended
      req_credits += int'(req_credit);
      wdata_credits += int'(wdata_credit);
      rsp_credits += int'(rsp_credit);

      if (fill_valid) begin
        take_fill();
      end

      // Snoops never meet a fill that is not yet acknowledged
      if (snp_valid) begin
        if (fill_out[CORE].exists(snp_addr)) begin
          fail($sformatf("core %0d snooped for %h before acknowledging its fill", CORE, snp_addr));
        end
        snoop_buffer.push_back('{op: snp_op, id: snp_id, addr: snp_addr,
                               due: cycle + longint'($urandom % (snoop_take_delay_max + 1))});
      end

      // The node has the acknowledgments sent last cycle
      foreach (acks_sent[i]) begin
        fill_out[CORE].delete(txn_addr[acks_sent[i]]);
        txn_busy[acks_sent[i]] = 0;
        line_busy.delete(txn_addr[acks_sent[i]]);
      end
      acks_sent.delete();

      // Take a snoop from the buffer and answer it
      if (snoop_buffer.size() != 0 && snoop_buffer[0].due <= cycle) begin
        answer_snoop(snoop_buffer.pop_front());
        snoop_return_owed++;
      end

      // Snoop credits, the first grant and then one back per snoop taken
      if (snoop_grant_left > 0) begin
        snp_credit <= 1'b1;
        snoop_grant_left--;
      end else if (snoop_return_owed > 0) begin
        snp_credit <= 1'b1;
        snoop_return_owed--;
      end

      // Response channel
      if (rsp_credits > 0) begin
        foreach (responses[i]) begin
          if (responses[i].due <= cycle) begin
            rsp_valid    <= 1'b1;
            rsp_op       <= responses[i].op;
            rsp_txn      <= responses[i].txn;
            rsp_state    <= responses[i].state;
            rsp_has_data <= responses[i].has_data;
            if (responses[i].op == CORE_RSP_FILL_ACK) begin
              acks_sent.push_back(responses[i].txn);
            end
            responses.delete(i);
            rsp_credits--;
            break;
          end
        end
      end

      // Write data channel, where snoop data needs no credit
      if (snoop_beats.size() != 0 && snoop_beats[0].due <= cycle) begin
        beat_t beat;
        beat = snoop_beats.pop_front();
        if (wdata_credits == 0 && wb_beats.size() != 0) begin
          snoop_data_no_credit++;
        end
        wdata_valid <= 1'b1;
        wdata_kind  <= beat.kind;
        wdata_txn   <= beat.txn;
        wdata_beat  <= beat.beat;
        wdata_data  <= beat.data;
        wdata_poison <= beat.poison;
        snoop_poison_beats += longint'(beat.poison);
      end else if (wb_beats.size() != 0 && wdata_credits > 0) begin
        beat_t beat;
        beat = wb_beats.pop_front();
        wdata_valid <= 1'b1;
        wdata_kind  <= beat.kind;
        wdata_txn   <= beat.txn;
        wdata_beat  <= beat.beat;
        wdata_data  <= beat.data;
        wdata_poison <= beat.poison;
        wb_poison_beats += longint'(beat.poison);
        wdata_credits--;
      end

      // Request channel
      generate_request();
      if (request_queue.size() != 0 && request_queue[0].due <= cycle && req_credits > 0) begin
        queued_request_t request;
        request = request_queue.pop_front();
        req_valid <= 1'b1;
        req_op    <= request.op;
        req_txn   <= request.txn;
        req_addr  <= request.addr;
        req_credits--;
        requests_sent++;
        if (request.op <= CORE_EVICT_CLEAN) begin
          expect_at_bank[CORE][bank_index(request.addr)][$].sent = cycle + 1;
        end
      end
    end
  end

  // Credits the core holds now, for the tests
  function automatic int held(int channel);
    case (channel)
      0: return req_credits;
      1: return wdata_credits;
      default: return rsp_credits;
    endcase
  endfunction

  function automatic bit idle();
    int busy = 0;
    for (int t = 0; t < TXNS; t++) begin
      busy += int'(txn_busy[t]);
    end
    return busy == 0 && request_queue.size() == 0 && wb_beats.size() == 0 &&
        snoop_beats.size() == 0 && responses.size() == 0 && snoop_buffer.size() == 0;
  endfunction

  // Send one request of the test's choosing, ahead of the random traffic
  function automatic bit send_directed(core_op_e op, line_addr_t addr);
    int txn;
    request_t expected;
    txn = free_txn();
    if (txn < 0 || line_busy.exists(addr)) begin
      return 0;
    end
    txn_busy[txn] = 1;
    txn_addr[txn] = addr;
    txn_op[txn] = op;
    line_busy[addr] = 1;
    request_queue.push_back('{op: op, txn: core_txn_t'(txn), addr: addr, due: 0});
    expected.op   = op;
    expected.txn  = core_txn_t'(txn);
    expected.addr = addr;
    expected.data = '0;
    expected.poison = '0;
    expected.sent = 0;
    expect_at_bank[CORE][bank_index(addr)].push_back(expected);
    return 1;
  endfunction

endmodule
