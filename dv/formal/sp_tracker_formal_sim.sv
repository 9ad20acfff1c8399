// Miss tracker match harness under random stimulus

module sp_tracker_formal_sim
  import sp_pkg::*;
  import sp_bank_pkg::*;
;

  localparam size_e SIZE = SIZE_LAYOUT;
  localparam int CYCLES = 20000;
  localparam int RESET_CYCLE = 9000;
  localparam int REPORT_CYCLES = 5000;
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int SET_BITS = cfg_set_bits(SIZE);

  logic clk;
  logic rst;
  cfg_t cfg;
  node_id_t node_id;
  logic [NUM_CORES-1:0] head_valid;
  core_req_t [NUM_CORES-1:0] head;
  logic [NUM_CORES-1:0] hint_valid;
  line_addr_t [NUM_CORES-1:0] hint_addr;
  line_data_t slot_data;
  cq_mask_t queue_valid;
  core_req_t [CQ_ENTRIES-1:0] queue_req;
  cq_mask_t queue_ready;
  cq_index_t queue_pick;
  core_mask_t engine_hold;
  tracker_mask_t engine_sent;
  tracker_mask_t victim_sent;
  tracker_mask_t engine_done;
  core_mask_t engine_shared;
  logic engine_dirty;
  tracker_mask_t victim_done;
  logic victim_dirty;
  line_data_t done_data;
  logic [FULL_WB_ENTRIES-1:0] wb_entry_valid;
  line_addr_t [FULL_WB_ENTRIES-1:0] wb_entry_addr;
  logic [1:0] victim_hold_valid;
  line_addr_t [1:0] victim_hold_addr;
  logic victim_free;
  logic [NUM_CORES-1:0] ack_valid;
  core_txn_t [NUM_CORES-1:0] ack_txn;
  logic home_req_ready;
  logic home_rsp_valid;
  msg_hdr_t home_rsp_hdr;
  line_data_t home_rsp_data;
  line_data_t read_data;
  poison_t read_poison;
  logic read_corrected;
  logic read_uncorrected;
  logic [$clog2(RSP_QUEUE_DEPTH+1)-1:0] rsp_count;
  snoop_mask_t snoop_ready;
  line_addr_t [SNOOP_ENTRIES-1:0] snoop_addr;
  logic [SNOOP_ENTRIES-1:0] snoop_inv;
  node_id_t [SNOOP_ENTRIES-1:0] snoop_home;
  txn_t [SNOOP_ENTRIES-1:0] snoop_home_txn;
  logic [$clog2(SNOOP_RSP_DEPTH+1)-1:0] snoop_rsp_count;
  logic worker_active;
  line_addr_t worker_addr;
  way_t worker_way;
  core_mask_t worker_cores;
  core_mask_t worker_shared;
  logic worker_dirty;
  logic worker_bound;
  tracker_index_t worker_tracker;
  logic finish_request;
  logic finish_inv;
  tracker_mask_t snoop_block;

  sp_tracker_formal #(
      .SIZE(SIZE)
  ) u_harness (
      .clk               (clk),
      .rst_in            (rst),
      .cfg_in            (cfg),
      .node_id           (node_id),
      .head_valid_in     (head_valid),
      .head_in           (head),
      .hint_valid_in     (hint_valid),
      .hint_addr_in      (hint_addr),
      .slot_data         (slot_data),
      .queue_valid       (queue_valid),
      .queue_req_in      (queue_req),
      .queue_ready_in    (queue_ready),
      .queue_pick        (queue_pick),
      .engine_hold       (engine_hold),
      .engine_sent       (engine_sent),
      .victim_sent       (victim_sent),
      .engine_done       (engine_done),
      .engine_shared     (engine_shared),
      .engine_dirty      (engine_dirty),
      .victim_done       (victim_done),
      .victim_dirty      (victim_dirty),
      .done_data         (done_data),
      .wb_entry_valid    (wb_entry_valid),
      .wb_entry_addr     (wb_entry_addr),
      .victim_hold_valid (victim_hold_valid),
      .victim_hold_addr  (victim_hold_addr),
      .victim_free       (victim_free),
      .ack_valid_in      (ack_valid),
      .ack_txn_in        (ack_txn),
      .home_req_ready    (home_req_ready),
      .home_rsp_valid    (home_rsp_valid),
      .home_rsp_hdr      (home_rsp_hdr),
      .home_rsp_data     (home_rsp_data),
      .read_data         (read_data),
      .read_poison       (read_poison),
      .read_corrected    (read_corrected),
      .read_uncorrected  (read_uncorrected),
      .rsp_count_in      (rsp_count),
      .snoop_ready       (snoop_ready),
      .snoop_addr_in     (snoop_addr),
      .snoop_inv         (snoop_inv),
      .snoop_home        (snoop_home),
      .snoop_home_txn    (snoop_home_txn),
      .snoop_rsp_count_in(snoop_rsp_count),
      .worker_active     (worker_active),
      .worker_addr_in    (worker_addr),
      .worker_way        (worker_way),
      .worker_cores      (worker_cores),
      .worker_shared     (worker_shared),
      .worker_dirty      (worker_dirty),
      .worker_bound      (worker_bound),
      .worker_tracker    (worker_tracker),
      .finish_request_in (finish_request),
      .finish_inv        (finish_inv),
      .snoop_block       (snoop_block)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // A few lines of bank 0 in two sets, so that requests meet
  function automatic line_addr_t random_line();
    line_addr_t addr;
    addr = '0;
    addr[BANK_BITS] = 1'($urandom_range(1));
    addr[BANK_BITS+SET_BITS+:3] = 3'($urandom_range(7));
    return addr;
  endfunction

  function automatic core_req_t random_request(core_id_t core);
    core_req_t req;
    req.core = core;
    req.txn  = core_txn_t'($urandom_range(15));
    req.addr = random_line();
    req.slot = wb_slot_t'($urandom_range(WB_SLOTS - 1));
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: req.op = CORE_RD_SHARED;
      4, 5, 6:    req.op = CORE_RD_UNIQUE;
      7:          req.op = CORE_UPGRADE;
      8:          req.op = CORE_WB_DIRTY;
      default:    req.op = CORE_EVICT_CLEAN;
    endcase
    return req;
  endfunction

  // Answer a tracker waiting on its home request
  task automatic pick_answer();
    int waiting[$];
    int t;
    for (int i = 0; i < TRACKERS_PER_BANK; i++) begin
      if (u_harness.trackers[i].busy && (u_harness.trackers[i].home == HOME_SENT)) begin
        waiting.push_back(i);
      end
    end
    if (waiting.size() == 0) begin
      return;
    end
    t = waiting[$urandom_range(waiting.size()-1)];
    home_rsp_valid = 1'b1;
    home_rsp_hdr = '0;
    home_rsp_hdr.txn = txn_t'(t);
    home_rsp_hdr.addr = u_harness.trackers[t].addr;
    home_rsp_hdr.state = ($urandom_range(1) != 0) ? STATE_S : STATE_E;
    if ($urandom_range(4) == 0) begin
      home_rsp_hdr.msg_type = MSG_RETRY;
    end else if (u_harness.trackers[t].home_type == MSG_UPGRADE) begin
      home_rsp_hdr.msg_type = MSG_GRANT_E;
    end else begin
      home_rsp_hdr.msg_type = MSG_DATA;
      home_rsp_hdr.has_data = 1'b1;
    end
  endtask

  // Snoop entries as the bank's snoop unit keeps them
  typedef enum int {
    ENTRY_FREE,
    ENTRY_READY,
    ENTRY_FLIGHT,
    ENTRY_HELD,
    ENTRY_SLEEP,
    ENTRY_WORK
  } entry_e;

  entry_e entry_state[SNOOP_ENTRIES];
  tracker_index_t entry_tracker[SNOOP_ENTRIES];
  int bound_cycles[TRACKERS_PER_BANK];
  int worker_entry;
  logic finish_sent;

  // Move the snoop entries on from the passes of the last cycle
  task automatic step_snoops(logic issued, snoop_index_t issue_index, logic decided,
                             snoop_index_t decide_index, logic decided_finish,
                             snoop_outcome_e outcome, tracker_index_t tracker, logic bound,
                             way_t way, logic finish_taken, tracker_mask_t released);
    if (issued) begin
      entry_state[issue_index] = ENTRY_FLIGHT;
    end
    if (finish_taken) begin
      finish_sent = 1'b1;
    end
    if (decided && decided_finish) begin
      finish_sent = 1'b0;
      if (outcome != SNOOP_REPLAY) begin
        entry_state[worker_entry] = ENTRY_FREE;
        worker_active = 1'b0;
      end
    end else if (decided) begin
      case (outcome)
        SNOOP_ANSWER: entry_state[decide_index] = ENTRY_FREE;
        SNOOP_HOLD: begin
          entry_state[decide_index]   = ENTRY_HELD;
          entry_tracker[decide_index] = tracker;
        end
        SNOOP_SLEEP: entry_state[decide_index] = ENTRY_SLEEP;
        SNOOP_WORK: begin
          entry_state[decide_index] = ENTRY_WORK;
          worker_entry = int'(decide_index);
          worker_active = 1'b1;
          worker_addr = snoop_decided_addr;
          worker_way = way;
          worker_bound = bound;
          worker_tracker = tracker;
          worker_cores = core_mask_t'($urandom_range(255));
          finish_inv = snoop_inv[decide_index];
        end
        default: entry_state[decide_index] = ENTRY_READY;
      endcase
      if (bound && (outcome == SNOOP_ANSWER)) begin
        bound_cycles[tracker] = $urandom_range(8, 1);
      end
    end

    // Release held snoops, wake sleeping ones and fill free entries
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      if ((entry_state[e] == ENTRY_HELD) && released[entry_tracker[e]]) begin
        entry_state[e] = ENTRY_READY;
      end
      if ((entry_state[e] == ENTRY_SLEEP) && snoop_wake) begin
        entry_state[e] = ENTRY_READY;
      end
      if ((entry_state[e] == ENTRY_FREE) && ($urandom_range(1023) == 0)) begin
        entry_state[e]    = ENTRY_READY;
        snoop_addr[e]     = random_line();
        snoop_inv[e]      = 1'($urandom_range(1));
        snoop_home[e]     = node_id_t'($urandom_range(NUM_NODES - 1));
        snoop_home_txn[e] = txn_t'($urandom_range(127));
      end
      snoop_ready[e] = entry_state[e] == ENTRY_READY;
    end

    // Bound and held snoops keep their trackers from resending
    snoop_block = '0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (bound_cycles[t] > 0) begin
        bound_cycles[t]--;
        snoop_block[t] = 1'b1;
      end
    end
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      if (entry_state[e] == ENTRY_HELD) begin
        snoop_block[entry_tracker[e]] = 1'b1;
      end
    end

    worker_shared = core_mask_t'($urandom_range(255));
    worker_dirty = $urandom_range(3) == 0;
    finish_request = worker_active && !finish_sent && ($urandom_range(3) == 0);
    snoop_rsp_count = ($urandom_range(7) == 0) ? 3'(SNOOP_RSP_DEPTH) : 3'($urandom_range(1));
  endtask

  int cycle;
  int seed;
  int snoops;
  int holds;
  int losses;
  int allocations;
  int completions;
  int merges;
  int waits;
  string test_name;
  tracker_mask_t busy_q;

  // Handshakes as taken at the clock edge
  logic [NUM_CORES-1:0] head_taken;
  logic [NUM_CORES-1:0] hint_taken;
  logic home_taken;

  logic snoop_issued;
  snoop_index_t snoop_issued_index;
  logic snoop_decided;
  snoop_index_t snoop_decided_index;
  logic snoop_decided_finish;
  snoop_outcome_e snoop_decided_outcome;
  tracker_index_t snoop_decided_tracker;
  logic snoop_decided_bound;
  way_t snoop_decided_way;
  line_addr_t snoop_decided_addr;
  logic finish_taken;
  tracker_mask_t snoop_released;
  logic snoop_wake;

  always @(posedge clk) begin
    snoop_issued <= u_harness.snoop_issue_valid;
    snoop_issued_index <= u_harness.snoop_issue_index;
    snoop_decided <= u_harness.snoop_decide_valid;
    snoop_decided_index <= u_harness.snoop_decide_index;
    snoop_decided_finish <= u_harness.snoop_decide_finish;
    snoop_decided_outcome <= u_harness.snoop_outcome;
    snoop_decided_tracker <= u_harness.snoop_tracker;
    snoop_decided_bound <= u_harness.snoop_bound;
    snoop_decided_way <= u_harness.snoop_way;
    snoop_decided_addr <= u_harness.u_pipe.op_d.addr;
    finish_taken <= u_harness.u_pipe.finish_issue;
    snoop_released <= u_harness.u_tracker.snoop_release;
    snoop_wake <= (u_harness.tracker_complete != '0) || victim_hold_valid[1] ||
        (u_harness.snoop_decide_valid && u_harness.snoop_decide_finish);
  end

  always @(posedge clk) begin
    head_taken <= head_valid & u_harness.head_pop;
    hint_taken <= hint_valid & u_harness.hint_pop;
    home_taken <= home_rsp_valid && u_harness.home_rsp.ready;
  end

  // Count what the properties saw
  always @(posedge clk) begin
    busy_q <= u_harness.tracker_busy;
    if (!rst) begin
      allocations <= allocations + int'(u_harness.alloc_valid);
      merges <= merges + int'(u_harness.merge_valid);
      waits <= waits + int'(u_harness.queue_insert_valid &&
                            (u_harness.queue_insert_wait == WAIT_TRACKER));
      completions <= completions + $countones(busy_q & ~u_harness.tracker_busy);
      snoops <= snoops + int'(u_harness.snoop_decide_valid && !u_harness.snoop_decide_finish);
      holds <= holds + int'(u_harness.snoop_decide_valid && (u_harness.snoop_outcome == SNOOP_HOLD));
      losses <= losses + int'(u_harness.snoop_lost != '0);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "formal_tracker_sim";
    end
    void'($urandom(seed));
    $display("%s: seed %0d", test_name, seed);

    allocations = 0;
    snoops = 0;
    holds = 0;
    losses = 0;
    snoop_ready = '0;
    snoop_addr = '0;
    snoop_inv = '0;
    snoop_home = '0;
    snoop_home_txn = '0;
    snoop_rsp_count = '0;
    worker_active = 1'b0;
    worker_addr = '0;
    worker_way = '0;
    worker_cores = '0;
    worker_shared = '0;
    worker_dirty = 1'b0;
    worker_bound = 1'b0;
    worker_tracker = '0;
    finish_request = 1'b0;
    finish_inv = 1'b0;
    finish_sent = 1'b0;
    snoop_block = '0;
    worker_entry = 0;
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      entry_state[e]   = ENTRY_FREE;
      entry_tracker[e] = '0;
    end
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      bound_cycles[t] = 0;
    end
    completions = 0;
    merges = 0;
    waits = 0;
    cfg = CFG_DEFAULT;
    node_id = '0;
    rst = 1'b1;
    head_valid = '0;
    head = '0;
    hint_valid = '0;
    hint_addr = '0;
    slot_data = '0;
    queue_valid = '0;
    queue_req = '0;
    queue_ready = '0;
    queue_pick = '0;
    engine_hold = '0;
    engine_sent = '0;
    victim_sent = '0;
    engine_done = '0;
    engine_shared = '0;
    engine_dirty = 1'b0;
    victim_done = '0;
    victim_dirty = 1'b0;
    done_data = '0;
    wb_entry_valid = '0;
    wb_entry_addr = '0;
    victim_hold_valid = '0;
    victim_hold_addr = '0;
    victim_free = 1'b1;
    ack_valid = '0;
    ack_txn = '0;
    home_req_ready = 1'b0;
    home_rsp_valid = 1'b0;
    home_rsp_hdr = '0;
    home_rsp_data = '0;
    read_data = '0;
    read_poison = '0;
    read_corrected = 1'b0;
    read_uncorrected = 1'b0;
    rsp_count = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset at the start and once in mid-traffic
      rst = (cycle < 3) || ((cycle >= RESET_CYCLE) && (cycle < RESET_CYCLE + 2));

      // Core requests and hints stay until taken, as in the input queues
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!head_valid[c] || head_taken[c]) begin
          head_valid[c] = $urandom_range(5) == 0;
          head[c] = random_request(core_id_t'(c));
        end
        if (!hint_valid[c] || hint_taken[c]) begin
          hint_valid[c] = $urandom_range(31) == 0;
          hint_addr[c]  = random_line();
        end
      end

      // Conflict queue entries come and go
      for (int e = 0; e < CQ_ENTRIES; e++) begin
        if ($urandom_range(15) == 0) begin
          queue_valid[e] = $urandom_range(3) == 0;
          queue_req[e]   = random_request(core_id_t'($urandom_range(NUM_CORES - 1)));
        end
        queue_ready[e] = queue_valid[e] && ($urandom_range(3) == 0);
      end
      queue_pick  = cq_index_t'($urandom_range(CQ_ENTRIES - 1));

      // Coherence engine answers the trackers that asked
      engine_sent = '0;
      victim_sent = '0;
      engine_done = '0;
      victim_done = '0;
      for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
        if (u_harness.trackers[t].busy) begin
          engine_sent[t] = (u_harness.trackers[t].engine == ENGINE_SEND) &&
              ($urandom_range(1) != 0);
          victim_sent[t] = (u_harness.trackers[t].victim == VICTIM_SNOOP) &&
              ($urandom_range(1) != 0);
        end
      end
      for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
        if (u_harness.trackers[t].busy && (u_harness.trackers[t].engine == ENGINE_WAIT) &&
            (engine_done == '0) && ($urandom_range(
                3
            ) == 0)) begin
          engine_done[t] = 1'b1;
        end
        if (u_harness.trackers[t].busy && (u_harness.trackers[t].victim == VICTIM_WAIT) &&
            (victim_done == '0) && ($urandom_range(
                3
            ) == 0)) begin
          victim_done[t] = 1'b1;
        end
      end
      engine_shared = core_mask_t'($urandom_range(255));
      engine_dirty = $urandom_range(3) == 0;
      victim_dirty = $urandom_range(3) == 0;
      engine_hold = ($urandom_range(15) == 0) ? core_mask_t'($urandom_range(255)) : '0;

      // Home answers, held until the trackers take them
      home_req_ready = $urandom_range(3) != 0;
      if (rst || (home_rsp_valid && home_taken)) begin
        home_rsp_valid = 1'b0;
      end
      if (!home_rsp_valid && !rst && ($urandom_range(3) == 0)) begin
        pick_answer();
      end

      // Cores acknowledge their fills
      for (int c = 0; c < NUM_CORES; c++) begin
        ack_valid[c] = 1'b0;
        for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
          if (u_harness.trackers[t].busy && u_harness.trackers[t].ack_pending[c] && ($urandom_range(
                  3
              ) == 0)) begin
            ack_valid[c] = 1'b1;
            ack_txn[c]   = u_harness.trackers[t].txns[c];
          end
        end
      end

      // Victim register, writeback buffer and response queue
      victim_free = $urandom_range(7) != 0;
      for (int h = 0; h < 2; h++) begin
        victim_hold_valid[h] = $urandom_range(15) == 0;
        victim_hold_addr[h]  = random_line();
      end
      for (int e = 0; e < FULL_WB_ENTRIES; e++) begin
        wb_entry_valid[e] = $urandom_range(63) == 0;
        wb_entry_addr[e]  = random_line();
      end
      rsp_count = 3'($urandom_range(RSP_QUEUE_DEPTH));

      // Snoops from homes, emptied by each reset
      if (rst) begin
        for (int e = 0; e < SNOOP_ENTRIES; e++) begin
          entry_state[e] = ENTRY_FREE;
        end
        for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
          bound_cycles[t] = 0;
        end
        worker_active = 1'b0;
        finish_sent   = 1'b0;
        step_snoops(1'b0, '0, 1'b0, '0, 1'b0, SNOOP_ANSWER, '0, 1'b0, '0, 1'b0, '0);
      end else begin
        step_snoops(snoop_issued, snoop_issued_index, snoop_decided, snoop_decided_index,
                    snoop_decided_finish, snoop_decided_outcome, snoop_decided_tracker,
                    snoop_decided_bound, snoop_decided_way, finish_taken, snoop_released);
      end

      if ((cycle + 1) % REPORT_CYCLES == 0) begin
        $display("%s: cycle %0d, %0d allocations, %0d completions, %0d merges, %0d waits",
                 test_name, cycle + 1, allocations, completions, merges, waits);
        $display("%s: cycle %0d, %0d snoops, %0d held, %0d took a backing-off copy", test_name,
                 cycle + 1, snoops, holds, losses);
      end
    end

    if (allocations < 100) begin
      $display("FAIL %s: only %0d allocations", test_name, allocations);
    end else if (completions < 50) begin
      $display("FAIL %s: only %0d completions", test_name, completions);
    end else if (waits == 0) begin
      $display("FAIL %s: no lookup waited on a tracker", test_name);
    end else if (merges == 0) begin
      $display("FAIL %s: no read merged into a tracker", test_name);
    end else if (holds == 0) begin
      $display("FAIL %s: no snoop was held by a tracker", test_name);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
