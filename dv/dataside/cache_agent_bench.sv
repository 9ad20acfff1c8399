// Cache agent bench for one cache size

module cache_agent_bench
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL,
    parameter string NAME = "full",
    parameter int    SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int BANKS = cfg_banks(SIZE);
  localparam int TRACKERS = cfg_trackers(SIZE);
  localparam int QUEUE_DEPTH = 4;
  localparam int STREAM_DEPTH = 2;
  localparam int REQUEST_DEPTH = 2;
  localparam int ANSWER_DEPTH = 2;
  localparam int WINDOW_LIMIT = 127;
  localparam int BLOCK_DISTANCE = 126;
  localparam int LINE_POOL = 12;

  logic                       rst;
  logic                       rst_always_on;
  node_id_t                   node_id;
  logic                       ring_enable;
  logic       [MAX_BANKS-1:0] clean_victim_valid;
  line_addr_t [MAX_BANKS-1:0] clean_victim_addr;

  // Resets and straps change only at the start of a cycle
  logic                       reset_request;
  logic                       always_on_reset_request;
  logic                       ring_request;

  sp_msg_if bank_req[BANKS] ();
  sp_msg_if bank_rsp[BANKS] ();
  sp_msg_if wb_in ();
  sp_msg_if snoop_rsp_in ();
  sp_msg_if req_out ();
  sp_msg_if rsp_in ();
  sp_msg_if rsp_out ();

  sp_cache_agent #(
      .SIZE(SIZE)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .rst_always_on     (rst_always_on),
      .node_id           (node_id),
      .ring_enable       (ring_enable),
      .bank_req          (bank_req),
      .bank_rsp          (bank_rsp),
      .clean_victim_valid(clean_victim_valid),
      .clean_victim_addr (clean_victim_addr),
      .wb_in             (wb_in),
      .snoop_rsp_in      (snoop_rsp_in),
      .req_out           (req_out),
      .rsp_in            (rsp_in),
      .rsp_out           (rsp_out)
  );

  // Bank ports as flat arrays
  logic       [BANKS-1:0] bank_req_valid;
  msg_hdr_t               bank_req_hdr   [BANKS];
  logic       [BANKS-1:0] bank_req_ready;
  logic       [BANKS-1:0] bank_rsp_valid;
  msg_hdr_t               bank_rsp_hdr   [BANKS];
  line_data_t             bank_rsp_data  [BANKS];
  logic       [BANKS-1:0] bank_rsp_ready;

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    assign bank_req[b].valid = bank_req_valid[b];
    assign bank_req[b].hdr   = bank_req_hdr[b];
    assign bank_req[b].data  = '0;
    assign bank_req_ready[b] = bank_req[b].ready;
    assign bank_rsp_valid[b] = bank_rsp[b].valid;
    assign bank_rsp_hdr[b]   = bank_rsp[b].hdr;
    assign bank_rsp_data[b]  = bank_rsp[b].data;
    assign bank_rsp[b].ready = bank_rsp_ready[b];
  end

  typedef struct {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  typedef struct {
    logic     valid;
    node_id_t home;
    int       count;
  } window_t;

  // Reference state, cache domain
  line_addr_t                 victim_queue       [  NUM_NODES] [        $];
  line_addr_t                 staged_victims     [          $];
  logic                       select_pending;
  msg_hdr_t                   select_expected;
  msg_hdr_t                   request_queue      [          $];
  logic                       request_waking;
  logic       [NUM_NODES-1:0] blocked_registered;
  message_t                   answer_queue       [      BANKS] [        $];
  logic                       answer_room        [      BANKS];
  window_t                    window             [   TRACKERS];
  logic                       tracker_busy       [   TRACKERS];
  logic                       tracker_sent       [   TRACKERS];

  // Reference state, always on
  int                         wb_sent            [  NUM_NODES];
  message_t                   stream             [          $];
  logic                       stream_last_wb;
  logic                       stream_waking;

  // Stimulus held until taken
  logic                       wb_valid;
  message_t                   wb_message;
  logic                       snoop_valid;
  message_t                   snoop_message;
  logic                       rsp_valid;
  message_t                   rsp_message;
  logic       [    BANKS-1:0] request_taken;
  logic                       wb_taken;
  logic                       snoop_taken;
  logic                       rsp_taken;

  // Statistics
  int                         cycle;
  int                         requests;
  int                         victims_carried;
  int                         victims_dropped;
  int                         strays;
  int                         victims_overflowed;
  int                         wbs;
  int                         snoop_responses;
  int                         responses;
  int                         granted        [state_e];
  int                         failed_requests;
  int                         blocked_cycles;
  int                         wait_count         [      BANKS];

  line_addr_t                 line_pool          [      BANKS] [LINE_POOL];
  bit                         reported           [line_addr_t];

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  %s: cycle %0d: %s", NAME, cycle, message);
    end
  endtask

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic line_addr_t random_addr();
    return line_addr_t'({$urandom, $urandom});
  endfunction

  function automatic node_id_t home_line(line_addr_t addr);
    return addr[HOME_LSB+:NODE_BITS];
  endfunction

  function automatic node_id_t request_home(line_addr_t addr);
    return ring_enable ? home_line(addr) : node_id;
  endfunction

  // A small pool of lines per bank, so that requests meet queued victims
  function automatic void build_pool();
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < LINE_POOL; i++) begin
        line_addr_t addr;
        addr = random_addr();
        if (SIZE == SIZE_FULL) begin
          addr[2:0] = 3'(b);
        end else begin
          addr[0] = 1'(b);
        end
        addr[HOME_LSB+:NODE_BITS] = node_id_t'(i % NUM_NODES);
        line_pool[b][i] = addr;
      end
    end
  endfunction

  function automatic line_addr_t pool_line(int bank);
    return line_pool[bank][$urandom_range(LINE_POOL-1)];
  endfunction

  // New stimulus on every port that is free
  task automatic new_stimulus(int request_percent, int victim_percent, int wb_percent,
                              int snoop_percent, int answer_percent, logic to_home_one);
    for (int b = 0; b < BANKS; b++) begin
      if (request_taken[b]) begin
        bank_req_valid[b] = 1'b0;
      end
      if (!bank_req_valid[b] && $urandom_range(99) < request_percent) begin
        int entry;
        entry = $urandom_range(TRACKERS_PER_BANK - 1);
        if (!tracker_busy[b*TRACKERS_PER_BANK+entry]) begin
          msg_hdr_t hdr;
          int shape;
          hdr = '0;
          hdr.msg_type = msg_type_e'($urandom_range(int'(MSG_RD_SHARED), int'(MSG_UPGRADE)));
          hdr.txn = txn_t'(b * TRACKERS_PER_BANK + entry);
          hdr.addr = pool_line(b);
          if (to_home_one) begin
            hdr.addr[HOME_LSB+:NODE_BITS] = 2'd1;
          end
          hdr.retry_count = retry_count_t'($urandom_range(3) == 0 ? $urandom_range(1, 6) : 0);
          hdr.reserved = hdr.retry_count > 4;
          shape = $urandom_range(5);
          if (shape == 0 || shape == 1) begin
            hdr.victim0.valid = 1'b1;
            hdr.victim0.addr = random_addr();
            hdr.victim0.addr[HOME_LSB+:NODE_BITS] = home_line(hdr.addr);
          end
          if (shape == 1 || shape == 2) begin
            hdr.victim1.valid = 1'b1;
            hdr.victim1.addr = random_addr();
            hdr.victim1.addr[HOME_LSB+:NODE_BITS] = home_line(hdr.addr);
          end
          bank_req_valid[b] = 1'b1;
          bank_req_hdr[b] = hdr;
          tracker_busy[b*TRACKERS_PER_BANK+entry] = 1'b1;
        end
      end
    end

    // A line is reported once until it is requested again
    for (int b = 0; b < MAX_BANKS; b++) begin
      clean_victim_valid[b] = 1'b0;
      clean_victim_addr[b]  = random_addr();
      if (b < BANKS && $urandom_range(99) < victim_percent) begin
        clean_victim_addr[b] = pool_line(b);
        if (!reported.exists(clean_victim_addr[b])) begin
          clean_victim_valid[b] = 1'b1;
          reported[clean_victim_addr[b]] = 1'b1;
        end
      end
    end

    if (wb_taken) begin
      wb_valid = 1'b0;
    end
    if (!wb_valid && $urandom_range(99) < wb_percent) begin
      line_addr_t addr;
      addr = random_addr();
      if (to_home_one) begin
        addr[HOME_LSB+:NODE_BITS] = 2'd1;
      end
      wb_valid = 1'b1;
      wb_message.hdr = '0;
      wb_message.hdr.msg_type = MSG_WB;
      wb_message.hdr.src_node = node_id;
      wb_message.hdr.dst_node = request_home(addr);
      wb_message.hdr.addr = addr;
      wb_message.hdr.poison = poison_t'($urandom_range(3));
      wb_message.hdr.has_data = 1'b1;
      wb_message.data = random_line();
    end

    if (snoop_taken) begin
      snoop_valid = 1'b0;
    end
    if (!snoop_valid && $urandom_range(99) < snoop_percent) begin
      snoop_valid = 1'b1;
      snoop_message.hdr = '0;
      snoop_message.hdr.msg_type = MSG_SNP_RSP;
      snoop_message.hdr.src_node = node_id;
      snoop_message.hdr.dst_node = node_id_t'($urandom);
      snoop_message.hdr.home_txn = txn_t'($urandom);
      snoop_message.hdr.addr = random_addr();
      snoop_message.hdr.has_data = $urandom_range(1);
      snoop_message.hdr.state = snoop_message.hdr.has_data ? STATE_I : STATE_S;
      snoop_message.data = snoop_message.hdr.has_data ? random_line() : '0;
    end

    // Answer a request that has left the node
    if (rsp_taken) begin
      rsp_valid = 1'b0;
    end
    if (!rsp_valid && (BANKS < 8) && $urandom_range(199) == 0) begin
      // A stray answer naming no bank of this size
      rsp_valid = 1'b1;
      rsp_message.hdr = '0;
      rsp_message.hdr.msg_type = MSG_DATA;
      rsp_message.hdr.dst_node = node_id;
      rsp_message.hdr.txn = txn_t'($urandom_range(BANKS * TRACKERS_PER_BANK, 63));
      rsp_message.hdr.addr = random_addr();
      rsp_message.hdr.has_data = 1'b1;
      rsp_message.data = random_line();
      strays++;
    end else if (!rsp_valid && $urandom_range(99) < answer_percent) begin
      int txn;
      txn = $urandom_range(TRACKERS - 1);
      for (int n = 0; n < TRACKERS && !tracker_sent[txn]; n++) begin
        txn = (txn + 1) % TRACKERS;
      end
      if (tracker_sent[txn]) begin
        rsp_valid = 1'b1;
        rsp_message.hdr = '0;
        rsp_message.hdr.msg_type = msg_type_e'($urandom_range(int'(MSG_DATA), int'(MSG_COMP)));
        rsp_message.hdr.src_node = node_id_t'($urandom);
        rsp_message.hdr.dst_node = node_id;
        rsp_message.hdr.requester = '{io: 1'b0, node: node_id};
        rsp_message.hdr.txn = txn_t'(txn);
        rsp_message.hdr.addr = random_addr();
        rsp_message.hdr.has_data = rsp_message.hdr.msg_type == MSG_DATA;
        rsp_message.hdr.state = STATE_E;

        // Grant every node state with Data, and fail some requests with Comp
        if (rsp_message.hdr.msg_type == MSG_DATA) begin
          rsp_message.hdr.state = state_e'($urandom_range(int'(STATE_S), int'(STATE_M)));
        end
        if (rsp_message.hdr.msg_type == MSG_COMP) begin
          rsp_message.hdr.error = $urandom_range(3) == 0;
        end
        rsp_message.data = rsp_message.hdr.has_data ? random_line() : '0;
        tracker_sent[txn] = 1'b0;
      end
    end

    request_taken = '0;
    wb_taken = 1'b0;
    snoop_taken = 1'b0;
    rsp_taken = 1'b0;
  endtask

  task automatic drive_ports();
    wb_in.valid = wb_valid;
    wb_in.hdr = wb_message.hdr;
    wb_in.data = wb_message.data;
    snoop_rsp_in.valid = snoop_valid;
    snoop_rsp_in.hdr = snoop_message.hdr;
    snoop_rsp_in.data = snoop_message.data;
    rsp_in.valid = rsp_valid;
    rsp_in.hdr = rsp_message.hdr;
    rsp_in.data = rsp_message.data;
  endtask

  // Every WB waits in a cycle after one in which a home's counter was 126 ahead
  // of an unanswered request to it
  function automatic logic near_limit(node_id_t home);
    for (int t = 0; t < TRACKERS; t++) begin
      if (window[t].valid && window[t].home == home &&
          ((wb_sent[home] - window[t].count) & 255) >= BLOCK_DISTANCE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // No WB ever leads an unanswered request to its home by 128 or more
  function automatic logic beyond_window(node_id_t home);
    for (int t = 0; t < TRACKERS; t++) begin
      if (window[t].valid && window[t].home == home &&
          ((wb_sent[home] + 1 - window[t].count) & 255) > WINDOW_LIMIT) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected stamped header, updating the victim queues as the request leaves
  function automatic msg_hdr_t stamp(msg_hdr_t hdr, ref line_addr_t raw_victims[$]);
    msg_hdr_t   result;
    node_id_t   home;
    line_addr_t candidates[$];
    int         take;
    result = hdr;
    home = request_home(hdr.addr);
    result.src_node = node_id;
    result.dst_node = home;
    result.requester = '{io: 1'b0, node: node_id};
    result.wb_count = wb_count_t'(wb_sent[home]);
    reported.delete(hdr.addr);

    // The requested line leaves every queue
    foreach (victim_queue[home][i]) begin
      if (victim_queue[home][i] != hdr.addr) begin
        candidates.push_back(victim_queue[home][i]);
      end else begin
        victims_dropped++;
      end
    end
    for (int i = staged_victims.size() - 1; i >= 0; i--) begin
      if (staged_victims[i] == hdr.addr) begin
        staged_victims.delete(i);
        victims_dropped++;
      end
    end
    for (int i = raw_victims.size() - 1; i >= 0; i--) begin
      if (raw_victims[i] == hdr.addr) begin
        raw_victims.delete(i);
        victims_dropped++;
      end
    end

    // Fill empty slots, victim0 first, oldest first
    take = 0;
    if (ring_enable && !hdr.victim0.valid) begin
      result.victim0 = '0;
      if (candidates.size() > take) begin
        result.victim0.valid = 1'b1;
        result.victim0.addr  = candidates[take];
        victims_carried++;
      end
      take++;
    end
    if (ring_enable && !hdr.victim1.valid) begin
      result.victim1 = '0;
      if (candidates.size() > take) begin
        result.victim1.valid = 1'b1;
        result.victim1.addr  = candidates[take];
        victims_carried++;
      end
      take++;
    end
    for (int i = 0; i < take && candidates.size() != 0; i++) begin
      void'(candidates.pop_front());
    end
    victim_queue[home] = candidates;
    return result;
  endfunction

  // Check one cycle against the reference and advance it
  task automatic check_cycle(logic req_ready, logic rsp_out_ready);
    line_addr_t raw_victims  [$];
    logic       expect_load;
    logic       stamp_now;
    logic       stream_ready;
    logic       wb_offer;
    logic       take_wb;
    logic       take_snoop;
    int         accepted;

    // The block formed in the last cycle
    wb_offer = wb_valid && blocked_registered == '0;
    for (int h = 0; h < NUM_NODES; h++) begin
      blocked_registered[h] = !rst && near_limit(node_id_t'(h));
    end

    // Ports behind a reset stay quiet
    if (rst && (bank_req_ready != '0 || req_out.valid || rsp_in.ready || bank_rsp_valid != '0)) begin
      fail("request or response port active in cache reset");
    end
    if (rst_always_on && (wb_in.ready || snoop_rsp_in.ready || rsp_out.valid)) begin
      fail("response stream active in reset");
    end

    // Requests out of the two-entry output queue
    if (!rst) begin
      if (req_out.valid != (request_queue.size() != 0)) begin
        fail($sformatf("request valid %b with %0d queued", req_out.valid, request_queue.size()));
      end else if (request_queue.size() != 0 && req_out.hdr != request_queue[0]) begin
        fail($sformatf("request header %h, expected %h", req_out.hdr, request_queue[0]));
      end
    end

    // Clean victims reported this cycle
    for (int b = 0; b < MAX_BANKS; b++) begin
      if (b < BANKS && clean_victim_valid[b] && ring_enable && !rst) begin
        raw_victims.push_back(clean_victim_addr[b]);
      end
    end

    // The selected request is stamped when the output queue has room
    stamp_now   = !rst && select_pending && request_queue.size() < REQUEST_DEPTH && !request_waking;
    expect_load = !rst && (!select_pending || stamp_now);
    if (request_queue.size() != 0 && req_ready && !rst) begin
      tracker_sent[int'(request_queue[0].txn)] = 1'b1;
      void'(request_queue.pop_front());
    end
    if (stamp_now) begin
      msg_hdr_t stamped;
      stamped = stamp(select_expected, raw_victims);
      window[int'(stamped.txn)] = '{
          valid: 1'b1,
          home: stamped.dst_node,
          count: int'(stamped.wb_count)
      };
      request_queue.push_back(stamped);
      select_pending = 1'b0;
      requests++;
    end

    // One bank request taken per cycle into the select register
    accepted = $countones(bank_req_ready);
    if ((bank_req_ready & ~bank_req_valid) != '0) begin
      fail("bank request ready without a request");
    end
    if (accepted != ((expect_load && bank_req_valid != '0) ? 1 : 0)) begin
      fail($sformatf(
           "%0d bank requests accepted, expected %0d",
           accepted,
           (expect_load && bank_req_valid != '0) ? 1 : 0
           ));
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_req_valid[b] && bank_req_ready[b]) begin
        select_pending = 1'b1;
        select_expected = bank_req_hdr[b];
        request_taken[b] = 1'b1;
        wait_count[b] = 0;
      end else if (bank_req_valid[b] && accepted != 0) begin
        wait_count[b]++;
        if (wait_count[b] >= BANKS) begin
          fail($sformatf("bank %0d passed over %0d times", b, wait_count[b]));
        end
      end
    end

    // Staged victims join their queues, the oldest leaving a full queue
    if (!rst) begin
      foreach (staged_victims[i]) begin
        node_id_t home;
        home = home_line(staged_victims[i]);
        victim_queue[home].push_back(staged_victims[i]);
        if (victim_queue[home].size() > QUEUE_DEPTH) begin
          void'(victim_queue[home].pop_front());
          victims_overflowed++;
        end
      end
      staged_victims = raw_victims;
    end

    // Responses queued for the bank named by the transaction, two per bank
    if (!rst) begin
      int bank;
      bank = (int'(rsp_message.hdr.txn) / TRACKERS_PER_BANK) % BANKS;
      for (int b = 0; b < BANKS; b++) begin
        logic expect_valid;
        expect_valid = answer_queue[b].size() != 0;
        if (bank_rsp_valid[b] != expect_valid) begin
          fail($sformatf(
               "bank %0d response valid %b, expected %b", b, bank_rsp_valid[b], expect_valid));
        end else if (expect_valid && (bank_rsp_hdr[b] != answer_queue[b][0].hdr ||
                                      bank_rsp_data[b] != answer_queue[b][0].data)) begin
          fail($sformatf("bank %0d response differs", b));
        end
      end
      if (rsp_in.ready != answer_room[bank]) begin
        fail($sformatf("response input ready %b for bank %0d, expected %b", rsp_in.ready, bank,
                       answer_room[bank]));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (answer_queue[b].size() != 0 && bank_rsp_ready[b]) begin
          message_t answered;
          answered = answer_queue[b].pop_front();
          responses++;
          if (answered.hdr.msg_type == MSG_DATA) begin
            granted[answered.hdr.state]++;
          end
          if (answered.hdr.msg_type == MSG_COMP && answered.hdr.error) begin
            failed_requests++;
          end
        end
      end
      if (rsp_valid && rsp_in.ready) begin
        answer_queue[bank].push_back(rsp_message);
        rsp_taken = 1'b1;
        if (int'(rsp_message.hdr.txn) < TRACKERS) begin
          window[int'(rsp_message.hdr.txn)].valid = 1'b0;
          tracker_busy[int'(rsp_message.hdr.txn)] = 1'b0;
        end
      end
    end

    // Room is registered, so a full queue takes nothing in the cycle it drains
    for (int b = 0; b < BANKS; b++) begin
      answer_room[b] = !rst && answer_queue[b].size() < ANSWER_DEPTH;
    end

    // Ordered stream: WB and snoop responses alternate when both are offered
    if (!rst_always_on) begin
      if (rsp_out.valid != (stream.size() != 0)) begin
        fail($sformatf("response stream valid %b with %0d held", rsp_out.valid, stream.size()));
      end else if (stream.size() != 0 && (rsp_out.hdr != stream[0].hdr ||
                                          rsp_out.data != stream[0].data)) begin
        fail($sformatf("response stream sent %h, expected %h", rsp_out.hdr, stream[0].hdr));
      end
      stream_ready = stream.size() < STREAM_DEPTH && !stream_waking;
      if (wb_valid && !wb_offer) begin
        blocked_cycles++;
      end
      take_wb = stream_ready && wb_offer && !(snoop_valid && stream_last_wb);
      take_snoop = stream_ready && snoop_valid && !take_wb;
      if ((wb_valid && wb_in.ready) != take_wb ||
          (snoop_valid && snoop_rsp_in.ready) != take_snoop) begin
        fail($sformatf(
             "stream took WB %b snoop %b, expected %b %b",
             wb_valid && wb_in.ready,
             snoop_valid && snoop_rsp_in.ready,
             take_wb,
             take_snoop
             ));
      end
      if (rsp_out.valid && rsp_out_ready) begin
        void'(stream.pop_front());
      end
      if (take_wb) begin
        message_t numbered;
        node_id_t home;
        home = wb_message.hdr.dst_node;
        if (beyond_window(home)) begin
          fail($sformatf("WB to home %0d taken 128 or more ahead of a request", home));
        end
        wb_sent[home] = (wb_sent[home] + 1) % 256;
        numbered = wb_message;
        numbered.hdr.wb_count = wb_count_t'(wb_sent[home]);
        stream.push_back(numbered);
        stream_last_wb = 1'b1;
        wb_taken = 1'b1;
        wbs++;
      end
      if (take_snoop) begin
        stream.push_back(snoop_message);
        stream_last_wb = 1'b0;
        snoop_taken = 1'b1;
        snoop_responses++;
      end
    end

    // Resets clear their own domain
    if (rst) begin
      foreach (victim_queue[h]) begin
        victim_queue[h].delete();
      end
      staged_victims.delete();
      reported.delete();
      select_pending = 1'b0;
      request_queue.delete();
      foreach (answer_queue[b]) begin
        answer_queue[b].delete();
      end
      for (int t = 0; t < TRACKERS; t++) begin
        window[t].valid = 1'b0;
        tracker_busy[t] = 1'b0;
        tracker_sent[t] = 1'b0;
      end
      bank_req_valid = '0;
      rsp_valid = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        wait_count[b] = 0;
      end
    end
    stream_waking  = rst_always_on;
    request_waking = rst;
    if (rst_always_on) begin
      stream.delete();
      stream_last_wb = 1'b0;
      foreach (wb_sent[h]) begin
        wb_sent[h] = 0;
      end
      wb_valid = 1'b0;
      snoop_valid = 1'b0;
    end
  endtask

  // One cycle: drive, let the outputs settle, check and advance
  task automatic run_cycle(int request_percent, int victim_percent, int wb_percent,
                           int snoop_percent, int answer_percent, int ready_percent,
                           logic to_home_one = 1'b0);
    logic req_ready;
    logic rsp_out_ready;
    @(negedge clk);
    cycle++;
    rst = reset_request;
    rst_always_on = always_on_reset_request;
    ring_enable = ring_request;
    new_stimulus(request_percent, victim_percent, wb_percent, snoop_percent, answer_percent,
                 to_home_one);
    req_ready = $urandom_range(99) < ready_percent;
    rsp_out_ready = $urandom_range(99) < ready_percent;
    for (int b = 0; b < BANKS; b++) begin
      bank_rsp_ready[b] = $urandom_range(99) < ready_percent;
    end
    req_out.ready = req_ready;
    rsp_out.ready = rsp_out_ready;
    drive_ports();
    #1;
    check_cycle(req_ready, rsp_out_ready);
  endtask

  task automatic reset_cycles(logic node_reset, int count);
    reset_request = 1'b1;
    always_on_reset_request = node_reset;
    repeat (count) run_cycle(40, 20, node_reset ? 0 : 40, 40, 0, 50);
    reset_request = 1'b0;
    always_on_reset_request = 1'b0;
  endtask

  // A request left unanswered holds back WBs 128 numbers ahead of it
  task automatic window_limit();
    int blocked_before;
    $display("  %s: writeback window", NAME);
    repeat (40) run_cycle(0, 0, 0, 0, 100, 100);
    blocked_before = blocked_cycles;
    repeat (2) begin
      run_cycle(100, 0, 0, 0, 0, 100, 1'b1);
    end
    repeat (400) run_cycle(0, 0, 100, 10, 0, 100, 1'b1);
    if (blocked_cycles == blocked_before) begin
      fail("no WB was held back by the window");
    end
    repeat (60) run_cycle(0, 0, 30, 10, 100, 100, 1'b1);
  endtask

  initial begin
    process::self().srandom(SEED);
    select_pending = 1'b0;
    request_waking = 1'b1;
    stream_waking = 1'b1;
    blocked_registered = '0;
    foreach (answer_room[b]) begin
      answer_room[b] = 1'b0;
    end
    done = 1'b0;
    errors = 0;
    cycle = 0;
    requests = 0;
    victims_carried = 0;
    victims_dropped = 0;
    strays = 0;
    victims_overflowed = 0;
    wbs = 0;
    snoop_responses = 0;
    responses = 0;
    failed_requests = 0;
    blocked_cycles = 0;
    node_id = node_id_t'($urandom);
    ring_enable = 1'b1;
    ring_request = 1'b1;
    rst = 1'b1;
    rst_always_on = 1'b1;
    build_pool();
    bank_req_valid = '0;
    request_taken = '0;
    wb_valid = 1'b0;
    snoop_valid = 1'b0;
    rsp_valid = 1'b0;
    wb_taken = 1'b0;
    snoop_taken = 1'b0;
    rsp_taken = 1'b0;
    clean_victim_valid = '0;
    clean_victim_addr = '0;
    for (int b = 0; b < BANKS; b++) begin
      bank_req_hdr[b] = '0;
      wait_count[b]   = 0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      tracker_busy[t] = 1'b0;
      tracker_sent[t] = 1'b0;
      window[t].valid = 1'b0;
    end
    reset_cycles(1'b1, 3);

    $display("  %s: random stalls", NAME);
    repeat (3000) run_cycle(30, 20, 20, 20, 30, 60);

    $display("  %s: no draining until full", NAME);
    repeat (200) run_cycle(60, 30, 60, 60, 30, 0);

    $display("  %s: full-rate drain", NAME);
    repeat (300) run_cycle(40, 20, 40, 40, 40, 100);

    $display("  %s: victim queues under pressure", NAME);
    repeat (2000) run_cycle(50, 70, 10, 10, 50, 80);

    window_limit();

    $display("  %s: cache reset in traffic", NAME);
    repeat (200) run_cycle(40, 30, 40, 40, 30, 60);
    reset_cycles(1'b0, 4);
    repeat (1000) run_cycle(40, 30, 40, 40, 30, 60);

    $display("  %s: node reset in traffic", NAME);
    reset_cycles(1'b1, 3);
    repeat (500) run_cycle(40, 30, 40, 40, 30, 60);

    $display("  %s: standalone build", NAME);
    repeat (100) run_cycle(0, 0, 0, 0, 100, 100);
    ring_request = 1'b0;
    repeat (1000) run_cycle(40, 30, 40, 40, 30, 60);

    $display("  %s: %0d requests, %0d victims carried, %0d dropped, %0d overflowed", NAME,
             requests, victims_carried, victims_dropped, victims_overflowed);
    $display("  %s: %0d WBs, %0d snoop responses, %0d bank responses, %0d blocked cycles", NAME,
             wbs, snoop_responses, responses, blocked_cycles);
    $display("  %s: %0d stray answers steered by their low bank bits", NAME, strays);
    $display("  %s: Data taken in S %0d, E %0d, M %0d, %0d Comp with error", NAME,
             granted[STATE_S], granted[STATE_E], granted[STATE_M], failed_requests);
    if (granted[STATE_S] == 0 || granted[STATE_M] == 0 || failed_requests == 0) begin
      fail("Data in S or M, or a failed request, never reached a bank");
    end
    if ((BANKS < 8) && (strays == 0)) begin
      fail("no stray answer was sent");
    end
    if (victims_carried == 0 || victims_dropped == 0 || victims_overflowed == 0) begin
      fail("victim queue cases not all reached");
    end
    done = 1'b1;
  end

endmodule
