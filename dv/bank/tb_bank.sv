// Cache bank testbench

module tb_bank;
  import sp_pkg::*;
  import sp_bank_pkg::*;
  import bank_tb_pkg::*;

  localparam node_id_t NODE = 2'd2;
  localparam int MAX_ERRORS = 10;
  localparam int WB_ENTRIES = FULL_WB_ENTRIES;
  localparam int TXNS = CORE_MAX_OUTSTANDING;

  // ---------------------------------------------------------------------
  // Clock, reset and the bank

  logic        clk;
  logic        rst;
  logic        test_enable;
  cfg_t        cfg;
  longint      cycle;
  logic        clean_victim_valid;
  line_addr_t  clean_victim_addr;
  err_report_t err;
  logic        gate_enable;
  logic        init_done;
  logic        ram_shutdown = 1'b0;

  sp_bank_req_if req ();
  sp_bank_rsp_if rsp ();
  sp_msg_if home_req ();
  sp_msg_if home_rsp ();
  sp_wb_if wb ();
  sp_engine_if engine ();
  sp_msg_if snoop_in ();
  sp_msg_if snoop_rsp ();

  // Way shutdown
  logic                  flush_req;
  logic [WAY_GROUPS-1:0] flush_groups;
  logic                  flush_busy;
  logic [WAY_GROUPS-1:0] group_sleep;
  logic                  idle;

  sp_bank #(
      .SIZE   (SIZE),
      .BANK   (BANK),
      .RING_EN(1'b1)
  ) u_bank (
      .clk               (clk),
      .rst               (rst),
      .node_id           (NODE),
      .test_enable       (test_enable),
      .cfg               (cfg),
      .req               (req),
      .rsp               (rsp),
      .home_req          (home_req),
      .home_rsp          (home_rsp),
      .wb                (wb),
      .engine            (engine),
      .snoop_in          (snoop_in),
      .snoop_rsp         (snoop_rsp),
      .clean_victim_valid(clean_victim_valid),
      .clean_victim_addr (clean_victim_addr),
      .err               (err),
      .gate_enable       (gate_enable),
      .init_done         (init_done),
      .flush_req         (flush_req),
      .flush_groups      (flush_groups),
      .flush_busy        (flush_busy),
      .group_sleep       (group_sleep),
      .ram_shutdown      (ram_shutdown),
      .idle              (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------
  // Knobs set by each test

  int                         issue_pct;
  int                         unique_pct;
  int                         upgrade_pct;
  int                         evict_pct;
  int                         write_pct;
  int                         writeback_pct;
  int                         illegal_pct;
  int                         max_outstanding;
  logic       [NUM_CORES-1:0] issuing;
  int                         rsp_ready_pct;
  int                         ack_delay_max;
  int                         home_ready_pct;
  int                         home_delay_min;
  int                         home_delay_max;
  int                         retry_pct;
  int                         max_retries;
  int                         fail_pct;
  int                         grant_s_pct;
  int                         grant_m_pct;
  int                         upgrade_data_pct;
  int                         engine_ready_pct;
  int                         engine_delay_min;
  int                         engine_delay_max;
  int                         wb_ready_pct;
  int                         wb_hold_min;
  int                         wb_hold_max;
  int                         take_allow_pct;
  bit                         wb_takes;
  bit                         home_from_memory;
  bit                         hold_core_snoops;
  line_addr_t                 pool             [          $];
  line_addr_t                 core_pool        [  NUM_CORES] [          $];
  bit                         expect_err       [ err_kind_e];
  bit                         check_mru;
  int                         poison_pct;

  // ---------------------------------------------------------------------
  // Reference state

  core_line_e                 core_state       [  NUM_CORES] [line_addr_t];
  line_data_t                 core_data        [  NUM_CORES] [line_addr_t];
  bit                         ack_wait         [  NUM_CORES] [line_addr_t];
  line_data_t                 golden           [line_addr_t];
  line_data_t                 memory           [line_addr_t];
  poison_t                    core_poison      [  NUM_CORES] [line_addr_t];
  poison_t                    golden_poison    [line_addr_t];
  poison_t                    memory_poison    [line_addr_t];
  state_e                     node_state       [line_addr_t];
  bit                         home_pending     [line_addr_t];
  int                         failed_lines     [line_addr_t];
  bit                         lost_lines       [line_addr_t];

  // Core requests in flight
  bit                         out_valid        [  NUM_CORES] [       TXNS];
  core_op_e                   out_op           [  NUM_CORES] [       TXNS];
  line_addr_t                 out_line         [  NUM_CORES] [       TXNS];
  longint                     out_start        [  NUM_CORES] [       TXNS];
  bit                         out_measure      [  NUM_CORES] [       TXNS];
  int                         line_txn         [  NUM_CORES] [line_addr_t];

  typedef enum int {
    PRESENT_IDLE,
    PRESENT_WAKE,
    PRESENT_VALID
  } present_e;

  present_e   present       [NUM_CORES];
  core_op_e   present_op    [NUM_CORES];
  core_txn_t  present_txn   [NUM_CORES];
  line_addr_t present_addr  [NUM_CORES];
  line_data_t present_data  [NUM_CORES];
  poison_t    present_poison[NUM_CORES];
  bit         measure_next;

  typedef struct {
    core_txn_t  txn;
    line_addr_t line;
    longint     due;
  } ack_t;

  ack_t   ack_queue            [ NUM_CORES] [$];

  // Statistics and results
  int     errors;
  int     fills;
  int     hits_measured;
  int     latency_min;
  int     latency_max;
  longint latency_sum;
  int     home_requests;
  int     retries_sent;
  int     held_on_release;
  int     evictions;
  int     writebacks;
  int     clean_reports;
  int     victims_in_request;
  int     engine_requests;
  int     poison_stores;
  int     poison_fills;
  int     poison_pushes;
  int     poison_snoop_answers;
  int     err_seen             [err_kind_e];
  longint last_activity;

  string  test_name;
  string  result_name;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %s: %s", result_name, message);
      $finish;
    end
  endtask

  function automatic line_data_t golden_of(line_addr_t line);
    if (!golden.exists(line)) begin
      golden[line] = initial_data(line);
      memory[line] = initial_data(line);
    end
    return golden[line];
  endfunction

  function automatic poison_t golden_poison_of(line_addr_t line);
    return golden_poison.exists(line) ? golden_poison[line] : '0;
  endfunction

  function automatic poison_t memory_poison_of(line_addr_t line);
    return memory_poison.exists(line) ? memory_poison[line] : '0;
  endfunction

  function automatic poison_t core_poison_of(int c, line_addr_t line);
    return core_poison[c].exists(line) ? core_poison[c][line] : '0;
  endfunction

  // Compare the beats that are not poisoned
  function automatic bit clean_beats_match(line_data_t seen, line_data_t expected, poison_t poison);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      if (!poison[b] && (seen[b*BEAT_BITS+:BEAT_BITS] != expected[b*BEAT_BITS+:BEAT_BITS])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Poison that a line leaving the bank must carry, or none for a line lost to an array error
  task automatic check_poison(line_addr_t line, poison_t seen, string what);
    if (!lost_lines.exists(line) && (seen != golden_poison_of(line))) begin
      fail($sformatf("%s of %h poison %b, expected %b", what, line, seen, golden_poison_of(line)));
    end
  endtask

  function automatic core_line_e state_of(int c, line_addr_t line);
    return core_state[c].exists(line) ? core_state[c][line] : CORE_I;
  endfunction

  function automatic bit any_core_holds(line_addr_t line);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (state_of(c, line) != CORE_I) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int lines_in_set(int set);
    int count;
    count = 0;
    foreach (node_state[line]) begin
      if (set_of_line(line) == set) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int enabled_ways();
    int ways;
    ways = 0;
    for (int g = 0; g < WAY_GROUPS; g++) begin
      ways += cfg.way_group_enable[g] ? WAY_GROUP_WAYS : 0;
    end
    return ways;
  endfunction

  // Recently used line of each set, for the replacement check
  line_addr_t recent_line[int];

  // A line leaves the node: it must be present, unrequested and in no core
  task automatic check_eviction(line_addr_t line, string how);
    if (!node_state.exists(line)) begin
      fail($sformatf("%s of line %h that the node does not hold", how, line));
    end
    if (home_pending.exists(line)) begin
      fail($sformatf("%s of line %h with a request in flight", how, line));
    end
    if (any_core_holds(line)) begin
      fail($sformatf("%s of line %h still held by a core", how, line));
    end
    if (check_mru && recent_line.exists(
            set_of_line(line)
        ) && (recent_line[set_of_line(
            line
        )] == line)) begin
      fail($sformatf("%s of line %h, the most recently used line of its set", how, line));
    end
    node_state.delete(line);
    evictions++;
  endtask

  // ---------------------------------------------------------------------
  // Core models


  task automatic core_response();
    int         c;
    int         txn;
    core_op_e   op;
    line_addr_t line;
    line_data_t expected;

    if (!(rsp.valid && rsp.ready)) begin
      return;
    end
    last_activity = cycle;
    c = int'(rsp.core);
    txn = int'(rsp.txn);
    if (!out_valid[c][txn]) begin
      fail($sformatf("response to core %0d txn %0d with no request", c, txn));
      return;
    end
    op   = out_op[c][txn];
    line = out_line[c][txn];

    if (out_measure[c][txn]) begin
      int latency;
      latency = int'(cycle - out_start[c][txn]);
      hits_measured++;
      latency_sum += longint'(latency);
      latency_min = (latency < latency_min) ? latency : latency_min;
      latency_max = (latency > latency_max) ? latency : latency_max;
    end

    case (op)
      CORE_RD_SHARED, CORE_RD_UNIQUE, CORE_UPGRADE: begin
        if (rsp.kind == CORE_FILL_ERROR) begin
          if (failed_lines.exists(line) && (failed_lines[line] > 0)) begin
            failed_lines[line]--;
          end else begin
            fail($sformatf("error completion of core %0d request for %h", c, line));
          end
          out_valid[c][txn] = 1'b0;
          line_txn[c].delete(line);
          return;
        end

        if (rsp.kind == CORE_FILL_GRANT) begin
          if ((op != CORE_UPGRADE) || (state_of(c, line) != CORE_S)) begin
            fail($sformatf("grant without data to core %0d for %h", c, line));
          end
          if (rsp.state != STATE_E) begin
            fail("grant not in E");
          end
        end else if (rsp.kind == CORE_FILL_DATA) begin
          expected = golden_of(line);
          check_poison(line, rsp.poison, "fill");
          if (!clean_beats_match(rsp.data, expected, rsp.poison)) begin
            fail($sformatf("core %0d read stale data for %h", c, line));
          end
          poison_fills += (rsp.poison != '0) ? 1 : 0;
          if ((op != CORE_RD_SHARED) && (rsp.state != STATE_E)) begin
            fail($sformatf("unique request of core %0d for %h granted %s", c, line, rsp.state.name()
                 ));
          end
          if ((rsp.state != STATE_S) && (rsp.state != STATE_E)) begin
            fail($sformatf("fill in state %s", rsp.state.name()));
          end
          core_data[c][line]   = rsp.data;
          core_poison[c][line] = rsp.poison;
        end else begin
          fail($sformatf("completion kind %s for a read", rsp.kind.name()));
        end

        // One writer or many readers among the cores
        for (int d = 0; d < NUM_CORES; d++) begin
          if (d != c) begin
            core_line_e other;
            other = state_of(d, line);
            if ((rsp.state == STATE_E) && (other != CORE_I)) begin
              fail($sformatf(
                   "core %0d granted E for %h while core %0d holds %s", c, line, d, other.name()));
            end
            if ((rsp.state == STATE_S) && (other != CORE_I) && (other != CORE_S)) begin
              fail($sformatf(
                   "core %0d granted S for %h while core %0d holds %s", c, line, d, other.name()));
            end
          end
        end

        if (!node_state.exists(line)) begin
          fail($sformatf("core %0d filled %h that the node does not hold", c, line));
        end
        core_state[c][line] = (rsp.state == STATE_E) ? CORE_E : CORE_S;
        ack_wait[c][line] = 1'b1;
        recent_line[set_of_line(line)] = line;
        ack_queue[c].push_back('{txn: core_txn_t'(txn), line: line,
                               due: cycle + longint'(between(1, ack_delay_max))});
        fills++;
      end

      CORE_WB_DIRTY: begin
        if (rsp.kind != CORE_FILL_WB_COMP) begin
          fail($sformatf("writeback of core %0d completed with %s", c, rsp.kind.name()));
        end
        if (state_of(c, line) == CORE_WB) begin
          core_state[c][line] = CORE_I;
        end
        out_valid[c][txn] = 1'b0;
        line_txn[c].delete(line);
      end

      default: begin
        if (rsp.kind != CORE_FILL_ERROR) begin
          fail("illegal opcode not completed with an error");
        end
        out_valid[c][txn] = 1'b0;
      end
    endcase
  endtask

  task automatic core_step(int c);
    // Acknowledge fills
    req.fill_ack_valid[c] <= 1'b0;
    if ((ack_queue[c].size() > 0) && (ack_queue[c][0].due <= cycle)) begin
      ack_t ack;
      ack = ack_queue[c].pop_front();
      req.fill_ack_valid[c] <= 1'b1;
      req.fill_ack_txn[c]   <= ack.txn;
      ack_wait[c].delete(ack.line);
      out_valid[c][int'(ack.txn)] = 1'b0;
      line_txn[c].delete(ack.line);
      last_activity = cycle;
    end

    // Request taken by the bank
    if (req.valid[c] && req.ready[c]) begin
      present[c] = PRESENT_IDLE;
      req.valid[c] <= 1'b0;
      req.wake[c]  <= 1'b0;
      out_start[c][int'(present_txn[c])] = cycle;
      last_activity = cycle;
    end

    // Store into a line held exclusively
    if ((pool_size(c) > 0) && chance(write_pct)) begin
      line_addr_t line;
      line = pick_line(c);
      if (((state_of(
              c, line
          ) == CORE_E) || (state_of(
              c, line
          ) == CORE_M)) && !ack_wait[c].exists(
              line
          )) begin
        golden[line]         = random_data();
        golden_poison[line]  = chance(poison_pct) ? poison_t'(between(1, 3)) : '0;
        core_data[c][line]   = golden[line];
        core_poison[c][line] = golden_poison[line];
        core_state[c][line]  = CORE_M;
        poison_stores += (golden_poison[line] != '0) ? 1 : 0;
      end
    end

    // Move a chosen request onto the channel, one cycle after its wake
    if (present[c] == PRESENT_WAKE) begin
      present[c] = PRESENT_VALID;
      req.valid[c] <= 1'b1;
      req.op[c]    <= present_op[c];
      req.txn[c]   <= present_txn[c];
      req.addr[c]  <= present_addr[c];
      req.data[c]  <= present_data[c];
      req.poison[c] <= present_poison[c];
    end

    if (issuing[c] && (present[c] == PRESENT_IDLE) && (pool_size(c) > 0) && chance(issue_pct)) begin
      core_issue(c);
    end
  endtask

  // A core uses its own pool when it has one
  function automatic int pool_size(int c);
    return (core_pool[c].size() > 0) ? core_pool[c].size() : pool.size();
  endfunction

  function automatic line_addr_t pick_line(int c);
    if (core_pool[c].size() > 0) begin
      return core_pool[c][$urandom%core_pool[c].size()];
    end
    return pool[$urandom%pool.size()];
  endfunction

  function automatic int free_txn(int c);
    int count;
    int free;
    count = 0;
    free  = -1;
    for (int t = 0; t < TXNS; t++) begin
      if (out_valid[c][t]) begin
        count++;
      end else if (free < 0) begin
        free = t;
      end
    end
    return (count < max_outstanding) ? free : -1;
  endfunction

  task automatic core_issue(int c);
    line_addr_t line;
    core_line_e state;
    core_op_e   op;
    int         txn;
    bit         send;

    line  = pick_line(c);
    state = state_of(c, line);
    txn   = free_txn(c);
    if (line_txn[c].exists(line) || ack_wait[c].exists(line) || (txn < 0)) begin
      return;
    end

    send = 1'b1;
    case (state)
      CORE_I:  op = chance(unique_pct) ? CORE_RD_UNIQUE : CORE_RD_SHARED;
      CORE_S: begin
        if (chance(upgrade_pct)) begin
          op = CORE_UPGRADE;
        end else if (chance(evict_pct)) begin
          op = CORE_EVICT_CLEAN;
        end else begin
          send = 1'b0;
        end
      end
      CORE_E: begin
        if (chance(evict_pct)) begin
          op = CORE_EVICT_CLEAN;
        end else begin
          send = 1'b0;
        end
      end
      CORE_M: begin
        if (chance(writeback_pct)) begin
          op = CORE_WB_DIRTY;
        end else begin
          send = 1'b0;
        end
      end
      default: send = 1'b0;
    endcase
    if (!send) begin
      return;
    end
    if (chance(illegal_pct)) begin
      op = core_op_e'(3'd5 + 3'($urandom % 3));
    end

    present[c]        = PRESENT_WAKE;
    present_op[c]     = op;
    present_txn[c]    = core_txn_t'(txn);
    present_addr[c]   = line;
    present_data[c]   = '0;
    present_poison[c] = '0;
    req.wake[c] <= 1'b1;

    case (op)
      CORE_EVICT_CLEAN: begin
        core_state[c][line] = CORE_I;
        present_txn[c]      = '0;
        return;
      end
      CORE_WB_DIRTY: begin
        present_data[c]     = core_data[c][line];
        present_poison[c]   = core_poison_of(c, line);
        core_state[c][line] = CORE_WB;
      end
      default: begin
      end
    endcase

    out_valid[c][txn]   = 1'b1;
    out_op[c][txn]      = op;
    out_line[c][txn]    = line;
    out_measure[c][txn] = measure_next;
    if ((op == CORE_RD_SHARED) || (op == CORE_RD_UNIQUE) || (op == CORE_UPGRADE) ||
        (op == CORE_WB_DIRTY)) begin
      line_txn[c][line] = txn;
    end
  endtask

  // ---------------------------------------------------------------------
  // Coherence engine model

  typedef struct {
    logic [ENGINE_TAG_BITS-1:0] tag;
    core_snp_op_e               op;
    line_addr_t                 addr;
    core_mask_t                 cores;
    longint                     due;
  } snoop_t;

  snoop_t snoops        [          $];
  bit     engine_snooped[line_addr_t];

  task automatic engine_step();
    engine.done_valid <= 1'b0;
    engine.request_ready <= chance(engine_ready_pct);

    if (engine.request_valid && engine.request_ready) begin
      snoop_t snoop;
      logic   victim;
      snoop.tag   = engine.request_tag;
      snoop.op    = engine.request_op;
      snoop.addr  = engine.request_addr;
      snoop.cores = engine.request_cores;
      snoop.due   = cycle + longint'(between(engine_delay_min, engine_delay_max));
      victim      = snoop.tag[ENGINE_VICTIM_BIT];
      engine_requests++;
      last_activity = cycle;
      if (snoop.tag[ENGINE_SNOOP_BIT]) begin
        engine_snooped[snoop.addr] = 1'b1;
      end

      if (victim && (snoop.op != CORE_SNP_INV)) begin
        fail("back-invalidation is not SnpInv");
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        core_line_e state;
        state = state_of(c, snoop.addr);
        if (victim && (state != CORE_I) && !snoop.cores[c]) begin
          fail($sformatf(
               "back-invalidation of %h misses core %0d in %s", snoop.addr, c, state.name()));
        end
        if ((state == CORE_E || state == CORE_M || state == CORE_WB) && !snoop.cores[c]) begin
          fail($sformatf("snoop of %h misses owner core %0d", snoop.addr, c));
        end
        if (snoop.cores[c] && ack_wait[c].exists(snoop.addr)) begin
          fail($sformatf(
               "snoop of %h reaches core %0d before its fill acknowledgment", snoop.addr, c));
        end
      end
      snoops.push_back(snoop);
    end

    foreach (snoops[i]) begin
      if ((snoops[i].due <= cycle) && !(hold_core_snoops && snoops[i].tag[ENGINE_SNOOP_BIT])) begin
        snoop_t     snoop;
        core_mask_t shared;
        logic       dirty;
        line_data_t data;
        poison_t    poison;
        snoop  = snoops[i];
        shared = '0;
        dirty  = 1'b0;
        data   = '0;
        poison = '0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (snoop.cores[c]) begin
            core_line_e state;
            state = state_of(c, snoop.addr);
            if ((state == CORE_M) || (state == CORE_WB)) begin
              dirty  = 1'b1;
              data   = core_data[c][snoop.addr];
              poison = core_poison_of(c, snoop.addr);
            end
            if ((snoop.op == CORE_SNP_SHARED) && (state != CORE_I) && (state != CORE_WB)) begin
              core_state[c][snoop.addr] = CORE_S;
              shared[c] = 1'b1;
            end else if (state != CORE_I) begin
              core_state[c][snoop.addr] = CORE_I;
            end
          end
        end
        engine.done_valid  <= 1'b1;
        engine.done_tag    <= snoop.tag;
        engine.done_shared <= shared;
        engine.done_dirty  <= dirty;
        engine.done_data   <= data;
        engine.done_poison <= poison;
        snoops.delete(i);
        last_activity = cycle;
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Home model

  typedef struct {
    txn_t       txn;
    msg_type_e  msg_type;
    line_addr_t addr;
    longint     due;
  } answer_t;

  answer_t    answers         [    $];
  bit         txn_active      [txn_t];
  int         txn_retries     [txn_t];
  bit         txn_reserved    [txn_t];
  line_addr_t txn_addr        [txn_t];
  msg_type_e  txn_type        [txn_t];

  // Cycles the presented answer has waited, and the limit while one is set
  int         home_wait;
  int         home_wait_max;
  int         home_hold_limit;

  task automatic home_step();
    home_req.ready <= chance(home_ready_pct);

    if (home_rsp.valid && !home_rsp.ready) begin
      home_wait++;
      if (home_wait > home_wait_max) begin
        home_wait_max = home_wait;
      end
      if ((home_hold_limit > 0) && (home_wait == home_hold_limit)) begin
        fail($sformatf(
             "%s for %h held %0d cycles at the bank input",
             home_rsp.hdr.msg_type.name(),
             home_rsp.hdr.addr,
             home_wait
             ));
      end
    end else begin
      home_wait = 0;
    end

    if (home_req.valid && home_req.ready) begin
      msg_hdr_t hdr;
      hdr = home_req.hdr;
      home_requests++;
      last_activity = cycle;

      if ((hdr.src_node != NODE) || (hdr.requester.io != 1'b0) ||
          (hdr.requester.node != NODE) || (hdr.dst_node != home_of(
              hdr.addr
          ))) begin
        fail($sformatf("request header fields wrong for %h", hdr.addr));
      end
      if ((int'(hdr.txn) / TRACKERS_PER_BANK) != BANK) begin
        fail($sformatf("request txn %0d outside the bank", hdr.txn));
      end
      if ((hdr.msg_type != MSG_RD_SHARED) && (hdr.msg_type != MSG_RD_UNIQUE) &&
          (hdr.msg_type != MSG_UPGRADE)) begin
        fail($sformatf("request type %s", hdr.msg_type.name()));
      end

      if (txn_active.exists(hdr.txn)) begin
        // Resend after a Retry
        // An Upgrade whose copy a snoop took while it backed off asks for data
        if ((txn_type[hdr.txn] == MSG_UPGRADE) && (hdr.msg_type == MSG_RD_UNIQUE) &&
            !node_state.exists(
                hdr.addr
            )) begin
          txn_type[hdr.txn] = MSG_RD_UNIQUE;
        end
        if ((hdr.addr != txn_addr[hdr.txn]) || (hdr.msg_type != txn_type[hdr.txn])) begin
          fail("resend differs from the retried request");
        end
        if (int'(hdr.retry_count) != txn_retries[hdr.txn]) begin
          fail($sformatf(
               "resend of %h carries retry count %0d, expected %0d",
               hdr.addr,
               hdr.retry_count,
               txn_retries[hdr.txn]
               ));
        end
        if (hdr.reserved != txn_reserved[hdr.txn]) begin
          fail("resend does not carry its reservation");
        end
        if (hdr.victim0.valid) begin
          fail("resend repeats its victim address");
        end
      end else begin
        if (hdr.retry_count != '0) begin
          fail("new request with a retry count");
        end
        if (home_pending.exists(hdr.addr)) begin
          fail($sformatf("second request in flight for %h", hdr.addr));
        end
        if (hdr.msg_type == MSG_UPGRADE) begin
          if (!node_state.exists(hdr.addr) || (node_state[hdr.addr] != STATE_S)) begin
            fail($sformatf("Upgrade for %h that the node does not hold in S", hdr.addr));
          end
        end else if (node_state.exists(hdr.addr)) begin
          fail($sformatf("%s for %h that the node already holds", hdr.msg_type.name(), hdr.addr));
        end

        // The miss's own clean victim
        if (hdr.victim0.valid) begin
          line_addr_t victim;
          victim = hdr.victim0.addr;
          if (set_of_line(victim) != set_of_line(hdr.addr)) begin
            fail("victim address outside the set of its miss");
          end
          if (golden_of(victim) != memory[victim]) begin
            fail($sformatf("dirty line %h reported as a clean victim", victim));
          end
          if (node_state.exists(victim) && (node_state[victim] == STATE_M)) begin
            fail($sformatf("line %h held in M reported as a clean victim", victim));
          end
          check_eviction(victim, "request victim");
          victims_in_request++;
        end

        txn_active[hdr.txn]    = 1'b1;
        txn_retries[hdr.txn]   = 0;
        txn_reserved[hdr.txn]  = 1'b0;
        txn_addr[hdr.txn]      = hdr.addr;
        txn_type[hdr.txn]      = hdr.msg_type;
        home_pending[hdr.addr] = 1'b1;
      end

      answers.push_back('{txn: hdr.txn, msg_type: hdr.msg_type, addr: hdr.addr,
                        due: cycle + longint'(between(home_delay_min, home_delay_max))});
    end

    // Present one answer at a time, held until the bank takes it
    if (home_rsp.valid && home_rsp.ready) begin
      home_rsp.valid <= 1'b0;
      last_activity = cycle;
    end else if (!home_rsp.valid) begin
      foreach (answers[i]) begin
        if (answers[i].due <= cycle) begin
          home_answer(answers[i]);
          answers.delete(i);
          break;
        end
      end
    end
  endtask

  task automatic home_answer(answer_t answer);
    msg_hdr_t   hdr;
    line_data_t data;

    hdr           = '0;
    hdr.src_node  = home_of(answer.addr);
    hdr.dst_node  = NODE;
    hdr.requester = '{io: 1'b0, node: NODE};
    hdr.txn       = answer.txn;
    hdr.addr      = answer.addr;
    data          = '0;

    if ((txn_retries[answer.txn] < max_retries) && chance(retry_pct)) begin
      hdr.msg_type = MSG_RETRY;
      hdr.reserved = txn_retries[answer.txn] >= int'(cfg.retry_limit);
      txn_reserved[answer.txn] = hdr.reserved;
      txn_retries[answer.txn]++;
      retries_sent++;
    end else if (chance(fail_pct)) begin
      hdr.msg_type = MSG_COMP;
      hdr.error    = 1'b1;
      txn_active.delete(answer.txn);
      home_pending.delete(answer.addr);
      failed_lines[answer.addr] = NUM_CORES;
    end else begin
      if ((answer.msg_type == MSG_UPGRADE) && !chance(upgrade_data_pct)) begin
        hdr.msg_type = MSG_GRANT_E;
        hdr.state    = STATE_E;
      end else begin
        hdr.msg_type = MSG_DATA;
        hdr.has_data = 1'b1;
        if (answer.msg_type == MSG_RD_SHARED) begin
          hdr.state = chance(grant_s_pct) ? STATE_S : STATE_E;
        end else begin
          hdr.state = chance(grant_m_pct) ? STATE_M : STATE_E;
        end
        data       = golden_of(answer.addr);
        hdr.poison = golden_poison_of(answer.addr);
        if (home_from_memory) begin
          data       = memory[answer.addr];
          hdr.poison = memory_poison_of(answer.addr);
        end
      end
      node_state[answer.addr] = hdr.state;
      txn_active.delete(answer.txn);
      home_pending.delete(answer.addr);
    end

    home_rsp.valid <= 1'b1;
    home_rsp.hdr   <= hdr;
    home_rsp.data  <= data;
  endtask

  // ---------------------------------------------------------------------
  // Writeback buffer model

  logic       [WB_ENTRIES-1:0] wb_valid;
  logic       [WB_ENTRIES-1:0] wb_done;
  line_addr_t                  wb_addr         [ WB_ENTRIES];
  line_data_t                  wb_data         [ WB_ENTRIES];
  poison_t                     wb_poison       [ WB_ENTRIES];
  longint                      wb_free         [ WB_ENTRIES];

  // Entries left to this bank, entries held without sending, and reservations
  int                          wb_capacity;
  bit                          wb_stall;
  int                          wb_reserved;
  int                          wb_refused;

  // WB sent this cycle, registered
  logic                        sent_valid;
  line_addr_t                  sent_addr;

  // Snoop takes, registered as in the buffer
  logic                        held_take_valid;
  line_addr_t                  held_take_addr;
  logic                        take_match;
  bit                          take_allowed;
  bit                          took;
  int                          take_requests;
  int                          take_hits;
  int                          take_misses;
  line_data_t                  taken_data      [line_addr_t];
  bit                          pushed_lines    [line_addr_t];
  int                          wb_sends        [line_addr_t];

  // Answer a take in the cycle after it, and the line one cycle later. The
  // entry being sent in that cycle is not takeable, but the model sends no WB
  // in a cycle that may carry a take hit.
  always_comb begin
    take_match = 1'b0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb.entry_valid[e] && (wb.entry_addr[e] == held_take_addr) &&
          !(sent_valid && (sent_addr == held_take_addr))) begin
        take_match = 1'b1;
      end
    end
  end

  assign wb.take_hit = wb_takes && held_take_valid && take_match;

  task automatic wb_step();
    int room;

    if (wb.push_valid && wb.push_ready) begin
      line_addr_t line;
      line = wb.push_addr;
      last_activity = cycle;
      if (wb_reserved == 0) begin
        fail($sformatf("writeback of %h pushed without a reservation", line));
      end else begin
        wb_reserved--;
      end
      if (!clean_beats_match(wb.push_data, golden_of(line), wb.push_poison)) begin
        fail($sformatf("writeback of %h carries stale data", line));
      end
      check_poison(line, wb.push_poison, "writeback");
      poison_pushes += (wb.push_poison != '0) ? 1 : 0;
      check_eviction(line, "writeback");
      if (!wb_takes) begin
        memory[line]        = wb.push_data;
        memory_poison[line] = wb.push_poison;
      end
      pushed_lines[line] = 1'b1;
      writebacks++;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (!wb_valid[e]) begin
          wb_valid[e]  = 1'b1;
          wb_addr[e]   = line;
          wb_data[e]   = wb.push_data;
          wb_poison[e] = wb.push_poison;
          wb_free[e]   = cycle + longint'(between(wb_hold_min, wb_hold_max));
          break;
        end
      end
    end

    // An entry leaves the bank's view in the cycle of its done, as in the
    // buffer. With takes on, memory sees a WB only when it is sent.
    sent_valid <= 1'b0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_done[e]) begin
        wb_done[e]  = 1'b0;
        wb_valid[e] = 1'b0;
        if (wb_takes) begin
          memory[wb_addr[e]]        = wb_data[e];
          memory_poison[wb_addr[e]] = wb_poison[e];
        end
        wb_sends[wb_addr[e]] = wb_sends.exists(wb_addr[e]) ? wb_sends[wb_addr[e]] + 1 : 1;
      end
    end

    // Free an entry and wake the bank in the next cycle
    wb.done_valid <= sent_valid || wb.take_hit;
    wb.done_addr  <= wb.take_hit ? held_take_addr : sent_addr;

    // Take a line for a snoop, one cycle after the allowance
    if (wb.take_valid && !take_allowed) begin
      fail($sformatf("take of %h without an allowance in the cycle before", wb.take_addr));
    end
    took = 1'b0;
    if (wb.take_hit) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (wb_valid[e] && (wb_addr[e] == held_take_addr)) begin
          wb_valid[e] = 1'b0;
          wb.take_data   <= wb_data[e];
          wb.take_poison <= wb_poison[e];
          taken_data[wb_addr[e]] = wb_data[e];
          take_hits++;
          took = 1'b1;
          last_activity = cycle;
          $display("[%0d] snoop takes the unsent writeback of %h", cycle, wb_addr[e]);
        end
      end
      if (!took) begin
        fail($sformatf("take hit on %h with no entry in the model", held_take_addr));
      end
    end else if (held_take_valid) begin
      take_misses++;
    end
    held_take_valid <= wb.take_valid;
    held_take_addr  <= wb.take_addr;
    take_requests += wb.take_request ? 1 : 0;

    if (wb.release_valid) begin
      if (wb_reserved == 0) begin
        fail("writeback reservation released but none held");
      end else begin
        wb_reserved--;
      end
    end
    // Count a request only while allowed, as the buffer does
    if (wb.reserve_valid && wb.reserve_allow) begin
      wb_reserved++;
    end else if (wb.reserve_valid) begin
      wb_refused++;
    end

    // Send no WB in a cycle that may carry a take hit, nor right after a take
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_valid[e] && !wb_done[e] && !wb_stall && (wb_free[e] <= cycle) &&
          !(wb_takes && (wb.take_allow || wb.take_valid || took))) begin
        wb_done[e] = 1'b1;
        sent_valid <= 1'b1;
        sent_addr  <= wb_addr[e];
        last_activity = cycle;
        break;
      end
    end

    take_allowed = wb.take_allow;
    wb.push_ready <= chance(wb_ready_pct) && ($countones(wb_valid) < wb_capacity);
    room = wb_capacity - $countones(wb_valid) - wb_reserved;
    wb.reserve_allow <= (room > 0) && chance(wb_ready_pct);
    wb.take_allow    <= wb.take_request && chance(take_allow_pct);
    for (int e = 0; e < WB_ENTRIES; e++) begin
      wb.entry_valid[e] <= wb_valid[e];
      wb.entry_addr[e]  <= wb_addr[e];
    end
  endtask

  // ---------------------------------------------------------------------
  // Home snoop model

  typedef struct {
    msg_hdr_t   hdr;
    line_data_t data;
    longint     when;
  } snoop_answer_t;

  msg_hdr_t      snoop_queue         [          $];
  snoop_answer_t snoop_answers       [          $];
  int            snoops_out;
  int            snoop_answers_taken;
  int            snoop_answer_order  [line_addr_t];
  bit            snoop_line_out      [line_addr_t];
  bit            snoop_rsp_hold;

  // Offer queued snoops one at a time, and apply every answer to the models
  task automatic snoop_step();
    snoop_rsp.ready <= !snoop_rsp_hold;
    if (snoop_in.valid && snoop_in.ready) begin
      last_activity = cycle;
    end
    if (!snoop_in.valid || snoop_in.ready) begin
      snoop_in.valid <= snoop_queue.size() != 0;
      if (snoop_queue.size() != 0) begin
        snoop_in.hdr <= snoop_queue.pop_front();
      end
    end

    if (snoop_rsp.valid && snoop_rsp.ready) begin
      msg_hdr_t   hdr;
      line_addr_t line;
      hdr = snoop_rsp.hdr;
      line = hdr.addr;
      last_activity = cycle;
      snoops_out--;
      snoop_line_out.delete(line);
      if ((hdr.msg_type != MSG_SNP_RSP) || (hdr.src_node != NODE) || (hdr.dst_node != home_of(
              line
          ))) begin
        fail($sformatf("snoop answer header fields wrong for %h", line));
      end
      if (hdr.has_data) begin
        if (!clean_beats_match(snoop_rsp.data, golden_of(line), hdr.poison)) begin
          fail($sformatf("snoop answer for %h carries stale data", line));
        end
        check_poison(line, hdr.poison, "snoop answer");
        poison_snoop_answers += (hdr.poison != '0) ? 1 : 0;
        memory[line]        = snoop_rsp.data;
        memory_poison[line] = hdr.poison;
      end else if (golden_of(line) != memory[line]) begin
        if ((hdr.state == STATE_I) || !node_state.exists(
                line
            ) || (node_state[line] == STATE_M)) begin
          fail($sformatf("snoop answer for dirty line %h has no data", line));
        end
      end
      if (hdr.state == STATE_I) begin
        node_state.delete(line);
      end else if (hdr.state == STATE_S) begin
        node_state[line] = STATE_S;
      end
      snoop_answers.push_back('{hdr: hdr, data: snoop_rsp.data, when: cycle});
      snoop_answer_order[line] = snoop_answers_taken;
      snoop_answers_taken++;
    end
  endtask

  task automatic send_snoop(line_addr_t line, bit inv, int home_txn);
    msg_hdr_t hdr;
    hdr          = '0;
    hdr.msg_type = inv ? MSG_SNP_INV : MSG_SNP_SHARED;
    hdr.src_node = home_of(line);
    hdr.dst_node = NODE;
    hdr.home_txn = txn_t'(home_txn);
    hdr.addr     = line;
    snoop_queue.push_back(hdr);
    snoop_line_out[line] = 1'b1;
    snoops_out++;
  endtask

  // Wait for the answer to the snoop of one line
  task automatic wait_snoop_answer(line_addr_t line, int limit, output snoop_answer_t answer);
    longint start;
    start = cycle;
    forever begin
      foreach (snoop_answers[i]) begin
        if (snoop_answers[i].hdr.addr == line) begin
          answer = snoop_answers[i];
          snoop_answers.delete(i);
          return;
        end
      end
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("no snoop answer for %h", line));
        answer = '{hdr: '0, data: '0, when: cycle};
        return;
      end
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------
  // Clean victims and error reports

  task automatic monitor_step();
    // Count snoops held in the cycle that their tracker is released
    if (u_bank.u_snoop.decide_valid && (u_bank.u_snoop.decide_outcome == SNOOP_HOLD) &&
        u_bank.u_snoop.release_tracker[u_bank.u_snoop.decide_tracker]) begin
      held_on_release++;
    end

    if (clean_victim_valid) begin
      line_addr_t line;
      line = clean_victim_addr;
      last_activity = cycle;
      if (golden_of(line) != memory[line]) begin
        fail($sformatf("dirty line %h reported clean", line));
      end
      if (node_state.exists(line) && (node_state[line] == STATE_M)) begin
        fail($sformatf("line %h held in M reported clean", line));
      end
      check_eviction(line, "clean victim report");
      clean_reports++;
    end

    if (err.valid) begin
      last_activity = cycle;
      for (int k = 0; k < ERR_KINDS; k++) begin
        err_kind_e kind;
        int        count;
        kind  = err_kind_e'(k);
        count = err_count(err, kind);
        if (count == 0) begin
          continue;
        end
        if (expect_err.exists(kind)) begin
          err_seen[kind] = err_seen.exists(kind) ? err_seen[kind] + count : count;
          $display("[%0d] error report %s x%0d for %h", cycle, kind.name(), count, err.addr);
        end else begin
          fail($sformatf("unexpected error report %s for %h", kind.name(), err.addr));
        end
      end
    end
  endtask

  // Every model steps once per clock, in a fixed order
  always @(posedge clk) begin
    if (!rst) begin
      core_response();
      engine_step();
      home_step();
      wb_step();
      snoop_step();
      monitor_step();
      for (int c = 0; c < NUM_CORES; c++) begin
        core_step(c);
      end
      rsp.ready <= chance(rsp_ready_pct);
    end
  end

  // ---------------------------------------------------------------------
  // Sequences

  // A reset loses the cached lines and everything in flight. Memory keeps
  // what was written back, and the cores start empty.
  task automatic clear_models();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_state[c].delete();
      core_data[c].delete();
      core_poison[c].delete();
      ack_wait[c].delete();
      line_txn[c].delete();
      ack_queue[c].delete();
      for (int t = 0; t < TXNS; t++) begin
        out_valid[c][t] = 1'b0;
      end
    end
    foreach (memory[line]) begin
      golden[line] = memory[line];
    end
    golden_poison = memory_poison;
    node_state.delete();
    home_pending.delete();
    failed_lines.delete();
    recent_line.delete();
    answers.delete();
    snoops.delete();
    snoop_queue.delete();
    snoop_answers.delete();
    snoop_line_out.delete();
    snoop_answer_order.delete();
    snoops_out = 0;
    engine_snooped.delete();
    taken_data.delete();
    pushed_lines.delete();
    wb_sends.delete();
    txn_active.delete();
    txn_retries.delete();
    txn_reserved.delete();
  endtask

  task automatic reset_bank();
    rst                  = 1'b1;
    req.valid            = '0;
    req.wake             = '0;
    req.fill_ack_valid   = '0;
    req.op               = '0;
    req.txn              = '0;
    req.addr             = '0;
    req.data             = '0;
    req.poison           = '0;
    req.fill_ack_txn     = '0;
    rsp.ready            = 1'b0;
    home_req.ready       = 1'b0;
    home_rsp.valid       = 1'b0;
    home_rsp.hdr         = '0;
    home_rsp.data        = '0;
    wb.push_ready        = 1'b0;
    wb.reserve_allow     = 1'b0;
    wb_reserved          = 0;
    wb.entry_valid       = '0;
    wb.entry_addr        = '0;
    sent_valid           = 1'b0;
    sent_addr            = '0;
    held_take_valid      = 1'b0;
    held_take_addr       = '0;
    wb.done_valid        = 1'b0;
    wb.done_addr         = '0;
    take_allowed         = 1'b0;
    wb.take_allow        = 1'b0;
    wb.take_data         = '0;
    wb.take_poison       = '0;
    engine.request_ready = 1'b0;
    engine.done_valid    = 1'b0;
    engine.done_tag      = '0;
    engine.done_shared   = '0;
    engine.done_dirty    = 1'b0;
    engine.done_data     = '0;
    engine.done_poison   = '0;
    snoop_in.valid       = 1'b0;
    snoop_in.hdr         = '0;
    snoop_in.data        = '0;
    snoop_rsp.ready      = 1'b1;
    flush_req            = 1'b0;
    flush_groups         = '0;
    group_sleep          = '0;
    wb_valid             = '0;
    wb_done              = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      present[c] = PRESENT_IDLE;
    end
    clear_models();
    repeat (4) @(posedge clk);
    rst = 1'b0;
    wait (init_done);
    @(posedge clk);
    $display("[%0d] bank initialized", cycle);
  endtask

  function automatic bit drained();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (present[c] != PRESENT_IDLE || ack_queue[c].size() != 0) begin
        return 1'b0;
      end
      for (int t = 0; t < TXNS; t++) begin
        if (out_valid[c][t]) begin
          return 1'b0;
        end
      end
    end
    return (answers.size() == 0) && !home_rsp.valid && (snoops.size() == 0) && (wb_valid == '0) &&
        (snoops_out == 0);
  endfunction

  // Stop issuing and wait until every request is answered
  task automatic drain(int limit);
    longint start;
    issuing = '0;
    start   = cycle;
    while (!drained() || (cycle - last_activity < 40)) begin
      @(posedge clk);
      if (cycle - start > longint'(limit)) begin
        fail("requests still outstanding at the drain limit");
        report_hang();
        return;
      end
    end
  endtask

  task automatic report_hang();
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int t = 0; t < TXNS; t++) begin
        if (out_valid[c][t]) begin
          $display("  core %0d txn %0d %s %h outstanding", c, t, out_op[c][t].name(),
                   out_line[c][t]);
        end
      end
    end
    $display("  answers %0d, snoops %0d, trackers busy %b, queue %b", answers.size(),
             snoops.size(), u_bank.tracker_busy, u_bank.queue_valid);
  endtask

  task automatic check_capacity();
    int checked[int];
    foreach (node_state[line]) begin
      int set;
      set = set_of_line(line);
      if (!checked.exists(set)) begin
        checked[set] = 1;
        if (lines_in_set(set) > enabled_ways()) begin
          fail($sformatf(
               "set %0d holds %0d lines in %0d enabled ways", set, lines_in_set(set), enabled_ways()
               ));
        end
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (core_state[c][line]) begin
        if ((core_state[c][line] != CORE_I) && !node_state.exists(line)) begin
          fail($sformatf("core %0d holds %h outside the inclusive cache", c, line));
        end
      end
    end
  endtask

  task automatic set_defaults();
    issue_pct        = 30;
    unique_pct       = 30;
    upgrade_pct      = 30;
    evict_pct        = 10;
    write_pct        = 5;
    writeback_pct    = 30;
    illegal_pct      = 0;
    max_outstanding  = 4;
    issuing          = '0;
    rsp_ready_pct    = 90;
    ack_delay_max    = 4;
    home_ready_pct   = 80;
    home_delay_min   = 4;
    home_delay_max   = 30;
    retry_pct        = 0;
    max_retries      = 6;
    fail_pct         = 0;
    grant_s_pct      = 10;
    grant_m_pct      = 5;
    upgrade_data_pct = 10;
    engine_ready_pct = 80;
    engine_delay_min = 1;
    engine_delay_max = 12;
    snoop_rsp_hold   = 1'b0;
    wb_ready_pct     = 80;
    wb_hold_min      = 2;
    wb_hold_max      = 20;
    wb_capacity      = WB_ENTRIES;
    take_allow_pct   = 75;
    wb_takes         = 1'b0;
    home_from_memory = 1'b0;
    hold_core_snoops = 1'b0;
    home_wait        = 0;
    home_wait_max    = 0;
    home_hold_limit  = 0;
    wb_stall         = 1'b0;
    measure_next     = 1'b0;
    check_mru        = 1'b0;
    poison_pct       = 0;
    cfg              = CFG_DEFAULT;
    test_enable      = 1'b0;
    latency_min      = 1000;
    latency_max      = 0;
    latency_sum      = 0;
    hits_measured    = 0;
  endtask

  function automatic void make_pool(int first_set, int sets, int lines_per_set);
    for (int s = 0; s < sets; s++) begin
      for (int l = 0; l < lines_per_set; l++) begin
        pool.push_back(make_line(first_set + s, 'h100 + l));
      end
    end
  endfunction

  // Start one request without waiting for it
  task automatic start_request(int c, core_op_e op, line_addr_t line, bit measure, output int txn);
    txn = free_txn(c);
    while (present[c] != PRESENT_IDLE || txn < 0) begin
      @(posedge clk);
      txn = free_txn(c);
    end
    present[c]        = PRESENT_WAKE;
    present_op[c]     = op;
    present_txn[c]    = core_txn_t'(txn);
    present_addr[c]   = line;
    present_data[c]   = (op == CORE_WB_DIRTY) ? core_data[c][line] : '0;
    present_poison[c] = (op == CORE_WB_DIRTY) ? core_poison_of(c, line) : '0;
    req.wake[c] <= 1'b1;
    if (op == CORE_EVICT_CLEAN) begin
      core_state[c][line] = CORE_I;
      present_txn[c] = '0;
    end else begin
      if (op == CORE_WB_DIRTY) begin
        core_state[c][line] = CORE_WB;
      end
      out_valid[c][txn]   = 1'b1;
      out_op[c][txn]      = op;
      out_line[c][txn]    = line;
      out_measure[c][txn] = measure;
      line_txn[c][line]   = txn;
    end
  endtask

  task automatic finish_request(int c, int txn);
    while (present[c] != PRESENT_IDLE || out_valid[c][txn] || ack_queue[c].size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Issue one request and wait for it to finish
  task automatic single_request(int c, core_op_e op, line_addr_t line, bit measure);
    int txn;
    start_request(c, op, line, measure, txn);
    finish_request(c, txn);
  endtask

  `include "bank_tests.svh"
  `include "bank_flush_tests.svh"
  `include "bank_snoop_path_tests.svh"
  `include "bank_walk_tests.svh"
  `include "bank_dir_error_tests.svh"
  `include "bank_sleep_tests.svh"
  `include "bank_probe_tests.svh"
  `include "bank_noway_tests.svh"

  // ---------------------------------------------------------------------
  // Test selection

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "bank_misses";
    end
    if (!$value$plusargs("NAME=%s", result_name)) begin
      result_name = test_name;
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    cycle         = 0;
    errors        = 0;
    last_activity = 0;
    set_defaults();
    reset_bank();

    case (test_name)
      "bank_hits":              test_hits();
      "bank_misses":            test_misses();
      "bank_conflicts":         test_conflicts();
      "bank_ecc":               test_ecc();
      "bank_lru":               test_lru();
      "bank_gate":              test_gate();
      "bank_snoops":            test_snoops();
      "bank_snoop_resend":      test_snoop_resend();
      "bank_snoop_release":     test_snoop_release();
      "bank_wb_full":           test_wb_full();
      "bank_flush":             test_flush();
      "bank_wb_take":           test_wb_take();
      "bank_worker_slot":       test_worker_slot();
      "bank_poison":            test_poison();
      "bank_flush_sweep":       test_flush_sweep();
      "bank_flush_noted":       test_flush_noted();
      "bank_flush_ue_count":    test_flush_ue_count();
      "bank_flush_ue_two_sets": test_flush_ue_two_sets();
      "bank_dir_group_ue":      test_dir_group_ue();
      "bank_group_wait":        test_group_wait();
      "bank_data_sleep":        test_data_sleep();
      "bank_probe_behind":      test_probe_behind();
      "bank_probe_snoop":       test_probe_snoop();
      "bank_probe_trackers":    test_probe_trackers();
      "bank_probe_move":        test_probe_move();
      "bank_probe_same_line":   test_probe_same_line();
      "bank_probe_hit":         test_probe_hit();
      "bank_tag_ue_noway":      test_tag_ue_noway();
      default:                  fail($sformatf("unknown test %s", test_name));
    endcase

    check_capacity();
    if (errors == 0) begin
      $display("PASS %s", result_name);
    end else begin
      $display("FAIL %s: %0d errors", result_name, errors);
    end
    $finish;
  end

endmodule
