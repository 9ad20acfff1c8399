// Home agent

module sp_home_agent
  import sp_pkg::*;
  import sp_home_pkg::*;
#(
    parameter bit    RING_EN = 1'b1,
    parameter size_e SIZE    = SIZE_FULL
) (
    input  logic            clk,
    input  logic            rst,
    input  node_id_t        node_id,
    input  logic            test_enable,
    input  logic            wake,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           sp_msg_if.sink   req_in,
           sp_msg_if.sink   rsp_in,
           sp_msg_if.source snp_out,
           sp_msg_if.source rsp_out,
           sp_mem_if.home   mem,
    output err_report_t     err,
    output logic            pipe_gate_enable
);

  localparam int TRACKERS = cfg_home_trackers(SIZE);
  localparam int SLOTS = cfg_home_wb_slots(SIZE);
  localparam int FILTER_SETS = cfg_filter_sets(SIZE);

  // Pipeline: read, decode and match, decide, write
  home_op_t                               s1;
  home_op_t                               s2;
  home_op_t                               s3;
  home_op_t                               issue;
  line_data_t                             issue_data;
  line_data_t                             s1_data;
  line_data_t                             s2_data;
  line_data_t                             s3_data;
  logic                                   ready;
  logic                                   ready_next;

  // Stage two results
  logic                                   s2_busy;
  logic                                   s3_busy;
  filter_row_t                            s2_row;
  logic            [     FILTER_WAYS-1:0] s2_single;
  logic            [     FILTER_WAYS-1:0] s2_double;
  filter_row_t                            s3_row;
  logic            [     FILTER_WAYS-1:0] s3_single;
  logic            [     FILTER_WAYS-1:0] s3_double;

  // Filter writes, which the standalone build leaves unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   s4_write;
  filter_set_t                            s4_set;
  filter_row_t                            s4_row;
  logic                                   row_write;
  filter_row_t                            new_row;
  logic                                   ovf_write;
  logic            [   OVERFLOW_BITS-1:0] ovf_write_index;
  logic                                   ovf_write_new;
  overflow_entry_t                        ovf_write_entry;
  logic                                   set_unknown;
  logic                                   evict_advance;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision outputs
  logic                                   alloc_valid;
  tracker_index_t                         alloc_index;
  tracker_alloc_t                         alloc;
  logic                                   evict_valid;
  tracker_index_t                         evict_index;
  tracker_alloc_t                         evict;
  logic                                   answer_push;
  msg_hdr_t                               answer_hdr;
  logic                                   resv_take;
  logic                                   resv_release;
  logic                                   slot_done;
  logic                                   slot_write;
  logic                                   complete_done;
  state_e                                 complete_grant;
  logic                                   filter_ce;
  logic                                   filter_ue;
  logic                                   request_error;
  line_addr_t                             candidate_addr;
  line_addr_t                             first_candidate;
  line_addr_t                             second_candidate;
  filter_way_t                            first_candidate_way;

  // Overflow lookup
  logic                                   ovf_hit;
  logic            [   OVERFLOW_BITS-1:0] ovf_hit_index;
  filter_entry_t                          ovf_hit_entry;
  logic                                   ovf_oldest_valid;
  logic            [   OVERFLOW_BITS-1:0] ovf_oldest_index;
  filter_entry_t                          ovf_oldest_entry;
  logic                                   ovf_free_valid;
  logic            [   OVERFLOW_BITS-1:0] ovf_free_index;
  logic                                   unknown_set;
  filter_way_t                            evict_way;

  // Reservations
  logic                                   resv_mine;
  logic                                   resv_blocked;
  logic                                   resv_agent_valid;
  logic            [$clog2(NUM_AGENTS):0] resv_count;
  logic                                   resv_candidate;

  // Trackers
  logic            [      TRACKER_BITS:0] free_trackers;
  tracker_index_t                         free_first;
  tracker_index_t                         free_second;
  logic            [        TRACKERS-1:0] trk_valid;
  logic                                   trk_match_busy;
  logic            [        TRACKERS-1:0] trk_first_match;
  logic            [        TRACKERS-1:0] trk_second_match;
  logic                                   trk_candidate_busy;
  logic            [        TRACKERS-1:0] trk_wb_match;
  logic                                   trk_wb_hit;
  tracker_t                               complete_view;
  logic                                   tracker_expects;
  logic                                   snoop_expected;

  // Writeback slots
  logic                                   slot_free_valid;
  logic                                   slot_match_busy;
  logic                                   slot_candidate_busy;
  logic                                   slot_wb_hit;
  logic                                   slot_op_valid;
  slot_index_t                            slot_op_index;
  line_addr_t                             slot_op_addr;
  node_id_t                               slot_op_node;
  logic                                   slot_op_take;

  // Completion ops
  logic                                   complete_valid;
  tracker_index_t                         complete_index;
  line_addr_t                             complete_addr;
  logic                                   complete_take;

  // Writebacks counted per node
  wb_count_t       [       NUM_NODES-1:0] wb_received;

  // Ingress
  answer_count_t                          answer_count;
  logic                                   wb_waiting;
  logic                                   drop_valid;
  line_addr_t                             drop_addr;

  // Pipeline clock gate
  logic                                   pipe_clk;
  logic                                   pipe_busy;

  sp_idle_gate #(
      .IDLE_BITS(IDLE_COUNT_BITS)
  ) u_gate (
      .clk        (clk),
      .rst        (rst),
      .test_enable(test_enable),
      .active     (pipe_busy),
      .idle_limit (cfg.home_idle),
      .gate_enable(pipe_gate_enable),
      .gated_clk  (pipe_clk)
  );

  logic ingress_busy;
  logic slots_busy;

  sp_home_ingress #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) u_ingress (
      .clk           (pipe_clk),
      .rst           (rst),
      .node_id       (node_id),
      .ready         (ready),
      .ready_next    (ready_next),
      .req_valid     (req_in.valid),
      .req_hdr       (req_in.hdr),
      .req_data      (req_in.data),
      .req_ready     (req_in.ready),
      .answer_count  (answer_count),
      .s1            (s1),
      .s2            (s2),
      .s3            (s3),
      .slot_valid    (slot_op_valid),
      .slot_index    (slot_op_index),
      .slot_addr     (slot_op_addr),
      .slot_node     (slot_op_node),
      .slot_take     (slot_op_take),
      .complete_valid(complete_valid),
      .complete_index(complete_index),
      .complete_addr (complete_addr),
      .complete_take (complete_take),
      .wb_waiting    (wb_waiting),
      .issue         (issue),
      .issue_data    (issue_data),
      .drop_valid    (drop_valid),
      .drop_addr     (drop_addr),
      .busy          (ingress_busy)
  );

  // Stage registers
  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      s1 <= '0;
      s2 <= '0;
      s3 <= '0;
    end else begin
      s1 <= issue;
      s2 <= s1;
      s3 <= s2;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (issue.valid && issue.kind == OP_REQUEST) begin
      s1_data <= issue_data;
    end
    if (s1.valid && s1.kind == OP_REQUEST) begin
      s2_data <= s1_data;
    end
    if (s2.valid && s2.kind == OP_REQUEST) begin
      s3_data <= s2_data;
    end
  end

  // Snoop filter, overflow entries and unknown sets
  if (RING_EN) begin : gen_filter
    logic                           filter_ready;
    logic                           filter_ready_next;
    filter_set_t                    s2_set;
    filter_way_t                    second_candidate_way;
    logic        [ FILTER_SETS-1:0] unknown;
    filter_way_t [FILTER_BANKS-1:0] evict_pointer;
    filter_set_t                    s3_set;

    sp_snoop_filter #(
        .SIZE(SIZE)
    ) u_filter (
        .clk        (pipe_clk),
        .rst        (rst),
        .read_valid (s1.valid),
        .read_set   (filter_set(s1.addr, SIZE)),
        .row        (s2_row),
        .row_single (s2_single),
        .row_double (s2_double),
        .write_valid(s4_write),
        .write_set  (s4_set),
        .write_row  (s4_row),
        .ready      (filter_ready),
        .ready_next (filter_ready_next)
    );

    assign s3_set = filter_set(s3.addr, SIZE);

    sp_snoop_filter_overflow u_overflow (
        .clk         (pipe_clk),
        .rst         (rst),
        .set         (s3_set),
        .tag         (filter_tag(s3.addr, SIZE)),
        .next_load   (s2.valid),
        .next_set    (s2_set),
        .next_tag    (filter_tag(s2.addr, SIZE)),
        .hit         (ovf_hit),
        .hit_index   (ovf_hit_index),
        .hit_entry   (ovf_hit_entry),
        .oldest_valid(ovf_oldest_valid),
        .oldest_index(ovf_oldest_index),
        .oldest_entry(ovf_oldest_entry),
        .free_valid  (ovf_free_valid),
        .free_index  (ovf_free_index),
        .write_valid (ovf_write),
        .write_index (ovf_write_index),
        .write_new   (ovf_write_new),
        .write_entry (ovf_write_entry)
    );

    // Sets that lost an entry to an uncorrectable error stay unknown until reset
    always_ff @(posedge pipe_clk) begin
      if (rst) begin
        unknown <= '0;
      end else if (set_unknown) begin
        unknown[s3_set[$clog2(FILTER_SETS)-1:0]] <= 1'b1;
      end
    end

    assign unknown_set = unknown[s3_set[$clog2(FILTER_SETS)-1:0]];

    // Eviction candidate per bank
    always_ff @(posedge pipe_clk) begin
      if (rst) begin
        evict_pointer <= '0;
      end else if (evict_advance) begin
        evict_pointer[filter_bank(s3_set)] <= evict_pointer[filter_bank(s3_set)] + 1'b1;
      end
    end

    assign evict_way = evict_pointer[filter_bank(s3_set)];
    assign ready = filter_ready && !rst;
    assign ready_next = filter_ready_next;

    // Take the candidates at the pointer and the way after it, because the op in the decide
    // stage may move the pointer of this bank before this op gets there
    assign s2_set = filter_set(s2.addr, SIZE);
    assign first_candidate_way = evict_pointer[filter_bank(s2_set)];
    assign first_candidate = filter_line(s2_row[first_candidate_way].tag, s2_set, node_id, SIZE);
    assign second_candidate_way = first_candidate_way + 1'b1;
    assign second_candidate = filter_line(s2_row[second_candidate_way].tag, s2_set, node_id, SIZE);
  end else begin : gen_no_filter
    assign s2_row = '0;
    assign s2_single = '0;
    assign s2_double = '0;
    assign ovf_hit = 1'b0;
    assign ovf_hit_index = '0;
    assign ovf_hit_entry = '0;
    assign ovf_oldest_valid = 1'b0;
    assign ovf_oldest_index = '0;
    assign ovf_oldest_entry = '0;
    assign ovf_free_valid = 1'b0;
    assign ovf_free_index = '0;
    assign unknown_set = 1'b0;
    assign evict_way = '0;
    assign first_candidate_way = '0;
    assign first_candidate = '0;
    assign second_candidate = '0;
    assign ready_next = 1'b1;

    // Hold the ports closed for the cycle after reset, as the filter build does
    logic started;

    always_ff @(posedge pipe_clk) begin
      if (rst) begin
        started <= 1'b0;
      end else begin
        started <= 1'b1;
      end
    end

    assign ready = started && !rst;
  end

  // Stage two: line match and the row read
  assign s2_busy = trk_match_busy || slot_match_busy;

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      s3_busy <= 1'b0;
    end else begin
      s3_busy <= s2_busy;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (s2.valid) begin
      s3_row <= s2_row;
      s3_single <= s2_single;
      s3_double <= s2_double;
    end
  end

  // Stage two: tracker match of both eviction candidates. Trackers that the decide stage
  // allocates in this cycle are added here, and trackers freed before the decision are masked
  // there.
  logic        [TRACKERS-1:0] first_candidate_busy;
  logic        [TRACKERS-1:0] second_candidate_busy;
  logic        [TRACKERS-1:0] s3_first_busy;
  logic        [TRACKERS-1:0] s3_second_busy;
  line_addr_t                 s3_first_candidate;
  line_addr_t                 s3_second_candidate;
  filter_way_t                s3_candidate_way;
  logic                       use_second;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      first_candidate_busy[i] = trk_first_match[i] ||
          (alloc_valid && alloc_index == TRACKER_BITS'(i) && alloc.addr == first_candidate) ||
          (evict_valid && evict_index == TRACKER_BITS'(i) && evict.addr == first_candidate);
      second_candidate_busy[i] = trk_second_match[i] ||
          (alloc_valid && alloc_index == TRACKER_BITS'(i) && alloc.addr == second_candidate) ||
          (evict_valid && evict_index == TRACKER_BITS'(i) && evict.addr == second_candidate);
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (s2.valid) begin
      s3_first_busy <= first_candidate_busy;
      s3_second_busy <= second_candidate_busy;
      s3_first_candidate <= first_candidate;
      s3_second_candidate <= second_candidate;
      s3_candidate_way <= first_candidate_way;
    end
  end

  // Stage three: the candidate at the pointer as it is now
  assign use_second = evict_way != s3_candidate_way;
  assign candidate_addr = use_second ? s3_second_candidate : s3_first_candidate;
  assign trk_candidate_busy = |((use_second ? s3_second_busy : s3_first_busy) & trk_valid);

  // Stage three: decision
  sp_home_decide #(
      .RING_EN(RING_EN),
      .SIZE   (SIZE)
  ) u_decide (
      .node_id         (node_id),
      .retry_limit     (cfg.retry_limit),
      .op              (s3),
      .busy            (s3_busy),
      .row             (s3_row),
      .row_single      (s3_single),
      .row_double      (s3_double),
      .unknown_set     (unknown_set),
      .ovf_hit         (ovf_hit),
      .ovf_hit_index   (ovf_hit_index),
      .ovf_hit_entry   (ovf_hit_entry),
      .ovf_oldest_valid(ovf_oldest_valid),
      .ovf_oldest_index(ovf_oldest_index),
      .ovf_oldest_entry(ovf_oldest_entry),
      .ovf_free_valid  (ovf_free_valid),
      .ovf_free_index  (ovf_free_index),
      .evict_way       (evict_way),
      .candidate_addr  (candidate_addr),
      .candidate_busy  (trk_candidate_busy || slot_candidate_busy || resv_candidate),
      .resv_mine       (resv_mine),
      .resv_blocked    (resv_blocked),
      .resv_agent_valid(resv_agent_valid),
      .resv_count      (resv_count),
      .free_trackers   (free_trackers),
      .free_first      (free_first),
      .free_second     (free_second),
      .wb_received     (wb_received),
      .complete_tracker(complete_view),
      .row_write       (row_write),
      .new_row         (new_row),
      .ovf_write       (ovf_write),
      .ovf_write_index (ovf_write_index),
      .ovf_write_new   (ovf_write_new),
      .ovf_write_entry (ovf_write_entry),
      .set_unknown     (set_unknown),
      .evict_advance   (evict_advance),
      .alloc_valid     (alloc_valid),
      .alloc_index     (alloc_index),
      .alloc           (alloc),
      .evict_valid     (evict_valid),
      .evict_index     (evict_index),
      .evict           (evict),
      .answer_valid    (answer_push),
      .answer          (answer_hdr),
      .resv_take       (resv_take),
      .resv_release    (resv_release),
      .slot_done       (slot_done),
      .slot_write      (slot_write),
      .complete_done   (complete_done),
      .complete_grant  (complete_grant),
      .filter_ce       (filter_ce),
      .filter_ue       (filter_ue),
      .request_error   (request_error)
  );

  // Stage four: filter write
  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      s4_write <= 1'b0;
    end else begin
      s4_write <= row_write;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (row_write) begin
      s4_set <= filter_set(s3.addr, SIZE);
      s4_row <= new_row;
    end
  end

  // Reservations
  sp_home_resv u_resv (
      .clk               (pipe_clk),
      .rst               (rst),
      .agent             (s3.req.requester),
      .txn               (s3.req.txn),
      .addr              (s3.addr),
      .mine              (resv_mine),
      .blocked           (resv_blocked),
      .agent_valid       (resv_agent_valid),
      .count             (resv_count),
      .candidate_load    (s2.valid),
      .first_candidate   (first_candidate),
      .second_candidate  (second_candidate),
      .use_second        (use_second),
      .candidate_reserved(resv_candidate),
      .take              (resv_take),
      .release_valid     (resv_release)
  );

  // Response input queue, with a registered ready
  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } response_t;

  response_t       rsp_in_message;
  response_t       rsp_head;
  logic            rsp_head_valid;
  logic            rsp_head_take;
  logic            rsp_push;
  logic      [1:0] rsp_queue_count;
  logic      [1:0] rsp_queue_count_next;
  logic            rsp_ready_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            rsp_queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_in_message.hdr = rsp_in.hdr;
  assign rsp_in_message.data = rsp_in.data;
  assign rsp_in.ready = rsp_ready_q && !rst;
  assign rsp_push = rsp_in.valid && rsp_in.ready;

  sp_fifo #(
      .DEPTH (2),
      .data_t(response_t)
  ) u_rsp_queue (
      .clk      (pipe_clk),
      .rst      (rst),
      .in_valid (rsp_push),
      .in_ready (rsp_queue_in_ready),
      .in_data  (rsp_in_message),
      .out_valid(rsp_head_valid),
      .out_ready(rsp_head_take),
      .out_data (rsp_head),
      .count    (rsp_queue_count)
  );

  assign rsp_queue_count_next = rsp_queue_count + 2'(rsp_push) - 2'(rsp_head_take);

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      rsp_ready_q <= 1'b0;
    end else begin
      rsp_ready_q <= ready_next && (rsp_queue_count_next < 2'd2);
    end
  end

  // Response stage, entered with the tracker match of its line
  /* verilator lint_off UNUSEDSIGNAL */
  msg_hdr_t                  rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  response_t                 rsp_message;
  logic                      rsp_valid;
  line_addr_t                rsp_match_addr;
  logic       [TRACKERS-1:0] rsp_match;
  logic       [TRACKERS-1:0] rsp_match_q;
  logic       [TRACKERS-1:0] rsp_wb_select;
  logic                      rsp_is_snoop;
  logic                      rsp_is_wb;
  logic                      wb_in_flight;
  logic                      wb_take_slot;
  logic                      wb_merge;
  logic                      rsp_accept;
  logic                      rsp_protocol_error;
  logic                      wb_count_error;

  assign rsp_head_take = rsp_head_valid && (!rsp_valid || rsp_accept);

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      rsp_valid <= 1'b0;
    end else if (rsp_head_take) begin
      rsp_valid <= 1'b1;
    end else if (rsp_accept) begin
      rsp_valid <= 1'b0;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (rsp_head_take) begin
      rsp_message <= rsp_head;
    end
  end

  // Match the line the stage holds next cycle, adding the trackers allocated in this one
  assign rsp_match_addr = rsp_head_take ? rsp_head.hdr.addr : rsp_message.hdr.addr;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      rsp_match[i] = trk_wb_match[i] ||
          (alloc_valid && alloc_index == TRACKER_BITS'(i) && alloc.addr == rsp_match_addr) ||
          (evict_valid && evict_index == TRACKER_BITS'(i) && evict.addr == rsp_match_addr);
    end
  end

  always_ff @(posedge pipe_clk) begin
    rsp_match_q <= rsp_match;
  end

  assign rsp_wb_select = rsp_match_q & trk_valid;
  assign trk_wb_hit = |rsp_wb_select;

  assign rsp_hdr = rsp_message.hdr;
  assign rsp_is_snoop = rsp_hdr.msg_type == MSG_SNP_RSP;
  assign rsp_is_wb = rsp_hdr.msg_type == MSG_WB;

  // A writeback waits while an op for its line is between the read and the decision. It also
  // waits while its line is the eviction candidate of the decision, because a slot taken in the
  // cycle of that eviction would find no entry and drop the data.
  assign wb_in_flight = (s1.valid && s1.addr == rsp_hdr.addr) ||
      (s2.valid && s2.addr == rsp_hdr.addr) || (s3.valid && s3.addr == rsp_hdr.addr) ||
      (RING_EN && s3.valid && s3.kind == OP_REQUEST &&
      (use_second ? s3_second_candidate == rsp_hdr.addr : s3_first_candidate == rsp_hdr.addr));
  assign wb_merge = rsp_is_wb && !wb_in_flight && trk_wb_hit;
  assign wb_take_slot = rsp_is_wb && !wb_in_flight && !trk_wb_hit && !slot_wb_hit &&
      slot_free_valid;
  assign wb_waiting = rsp_valid && rsp_is_wb && wb_in_flight;

  assign rsp_accept = rsp_valid && ready && (!rsp_is_wb || wb_merge || wb_take_slot);

  assign snoop_expected = tracker_expects && (int'(rsp_hdr.home_txn) < TRACKERS);
  assign rsp_protocol_error = rsp_accept &&
      ((rsp_is_snoop && !snoop_expected) || (!rsp_is_snoop && !rsp_is_wb));
  assign wb_count_error = rsp_accept && rsp_is_wb &&
      (rsp_hdr.wb_count != wb_received[rsp_hdr.src_node] + 1'b1);

  // Count writebacks on the free clock, because every request is checked against these counts
  always_ff @(posedge clk) begin
    if (rst) begin
      wb_received <= '0;
    end else if (rsp_accept && rsp_is_wb) begin
      wb_received[rsp_hdr.src_node] <= wb_received[rsp_hdr.src_node] + 1'b1;
    end
  end

  // Source of the write in the output register, told when the memory port takes it
  logic           write_accepted;
  logic           write_from_slot;
  slot_index_t    write_slot;
  tracker_index_t write_tracker;

  // Tracker file
  logic           snoop_valid;
  msg_hdr_t       snoop_hdr;
  logic           snoop_take;
  logic           read_valid;
  line_addr_t     read_addr;
  tracker_index_t read_index;
  logic           read_take;
  logic           trk_write_valid;
  line_addr_t     trk_write_addr;
  line_data_t     trk_write_data;
  byte_mask_t     trk_write_mask;
  poison_t        trk_write_poison;
  logic           trk_write_take;
  tracker_index_t trk_write_index;
  logic           trk_answer_valid;
  msg_hdr_t       trk_answer_hdr;
  line_data_t     trk_answer_data;
  logic           trk_answer_take;

  sp_home_trackers #(
      .TRACKERS(TRACKERS)
  ) u_trackers (
      .clk                   (clk),
      .rst                   (rst),
      .test_enable           (test_enable),
      .idle_limit            (cfg.entry_idle),
      .node_id               (node_id),
      .alloc_valid           (alloc_valid),
      .alloc_index           (alloc_index),
      .alloc                 (alloc),
      .alloc_data            (s3_data),
      .evict_valid           (evict_valid),
      .evict_index           (evict_index),
      .evict                 (evict),
      .free_count            (free_trackers),
      .free_first            (free_first),
      .free_second           (free_second),
      .valid                 (trk_valid),
      .match_addr            (s2.addr),
      .match_busy            (trk_match_busy),
      .first_candidate_addr  (first_candidate),
      .first_candidate_match (trk_first_match),
      .second_candidate_addr (second_candidate),
      .second_candidate_match(trk_second_match),
      .wb_addr               (rsp_match_addr),
      .wb_match              (trk_wb_match),
      .rsp_valid             (rsp_accept && ((rsp_is_snoop && snoop_expected) || wb_merge)),
      .rsp_index             (tracker_index_t'(rsp_hdr.home_txn)),
      .rsp_wb_select         (rsp_wb_select),
      .rsp_wb                (rsp_is_wb),
      .rsp_node              (rsp_hdr.src_node),
      .rsp_shared            (rsp_hdr.state == STATE_S),
      .rsp_has_data          (rsp_hdr.has_data),
      .rsp_data              (rsp_message.data),
      .rsp_poison            (rsp_hdr.poison),
      .wb_received           (wb_received),
      .snoop_valid           (snoop_valid),
      .snoop_hdr             (snoop_hdr),
      .snoop_take            (snoop_take),
      .read_valid            (read_valid),
      .read_addr             (read_addr),
      .read_index            (read_index),
      .read_take             (read_take),
      .read_data_valid       (mem.read_data_valid),
      .read_data_index       (tracker_index_t'(mem.read_data_id)),
      .read_data             (mem.read_data),
      .read_poison           (mem.read_data_poison),
      .read_error            (mem.read_data_error),
      .complete_valid        (complete_valid),
      .complete_index        (complete_index),
      .complete_addr         (complete_addr),
      .complete_take         (complete_take),
      .complete_done         (complete_done),
      .complete_done_index   (s3.tracker),
      .complete_grant        (complete_grant),
      .complete_view_index   (s3.tracker),
      .complete_view         (complete_view),
      .rsp_expected          (tracker_expects),
      .write_valid           (trk_write_valid),
      .write_addr            (trk_write_addr),
      .write_data            (trk_write_data),
      .write_mask            (trk_write_mask),
      .write_poison          (trk_write_poison),
      .write_index           (trk_write_index),
      .write_take            (trk_write_take),
      .write_done            (write_accepted && !write_from_slot),
      .write_done_index      (write_tracker),
      .answer_valid          (trk_answer_valid),
      .answer_hdr            (trk_answer_hdr),
      .answer_data           (trk_answer_data),
      .answer_take           (trk_answer_take)
  );

  // Writeback slots
  logic        slot_write_valid;
  line_addr_t  slot_write_addr;
  line_data_t  slot_write_data;
  poison_t     slot_write_poison;
  logic        slot_write_take;
  slot_index_t slot_write_index;


  sp_home_wb_slots #(
      .SLOTS(SLOTS)
  ) u_slots (
      .clk             (pipe_clk),
      .rst             (rst),
      .alloc_valid     (rsp_accept && wb_take_slot),
      .alloc_addr      (rsp_hdr.addr),
      .alloc_node      (rsp_hdr.src_node),
      .alloc_data      (rsp_message.data),
      .alloc_poison    (rsp_hdr.poison),
      .free_valid      (slot_free_valid),
      .match_addr      (s2.addr),
      .match_busy      (slot_match_busy),
      .candidate_load  (s2.valid),
      .first_candidate (first_candidate),
      .second_candidate(second_candidate),
      .use_second      (use_second),
      .candidate_busy  (slot_candidate_busy),
      .wb_addr         (rsp_hdr.addr),
      .wb_hit          (slot_wb_hit),
      .op_valid        (slot_op_valid),
      .op_index        (slot_op_index),
      .op_addr         (slot_op_addr),
      .op_node         (slot_op_node),
      .op_take         (slot_op_take),
      .done_valid      (slot_done),
      .done_index      (s3.slot),
      .done_write      (slot_write),
      .write_valid     (slot_write_valid),
      .write_addr      (slot_write_addr),
      .write_data      (slot_write_data),
      .write_poison    (slot_write_poison),
      .write_index     (slot_write_index),
      .write_take      (slot_write_take),
      .write_done      (write_accepted && write_from_slot),
      .write_done_index(write_slot),
      .busy            (slots_busy)
  );

  // Snoops out, held stable until taken
  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      snp_out.valid <= 1'b0;
    end else if (!snp_out.valid || snp_out.ready) begin
      snp_out.valid <= snoop_valid;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (snoop_take) begin
      snp_out.hdr <= snoop_hdr;
    end
  end

  assign snoop_take   = snoop_valid && (!snp_out.valid || snp_out.ready);
  assign snp_out.data = '0;

  // Retries and failed-request answers
  logic     answer_out_valid;
  msg_hdr_t answer_out_hdr;
  logic     answer_out_take;
  // Ingress credits keep a place for every answer, so the queue is never full
  /* verilator lint_off UNUSEDSIGNAL */
  logic     answer_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sp_fifo #(
      .DEPTH (RETRY_SLOTS),
      .data_t(msg_hdr_t)
  ) u_answers (
      .clk      (pipe_clk),
      .rst      (rst),
      .in_valid (answer_push),
      .in_ready (answer_in_ready),
      .in_data  (answer_hdr),
      .out_valid(answer_out_valid),
      .out_ready(answer_out_take),
      .out_data (answer_out_hdr),
      .count    (answer_count)
  );

  // Responses out: tracker answers and Retries take turns
  logic rsp_load;
  logic prefer_answer_queue;

  assign rsp_load = !rsp_out.valid || rsp_out.ready;
  assign answer_out_take = rsp_load && answer_out_valid &&
      (prefer_answer_queue || !trk_answer_valid);
  assign trk_answer_take = rsp_load && trk_answer_valid && !answer_out_take;

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      rsp_out.valid <= 1'b0;
      prefer_answer_queue <= 1'b0;
    end else begin
      if (rsp_load) begin
        rsp_out.valid <= answer_out_valid || trk_answer_valid;
      end
      if (answer_out_take) begin
        prefer_answer_queue <= 1'b0;
      end else if (trk_answer_take) begin
        prefer_answer_queue <= 1'b1;
      end
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (answer_out_take) begin
      rsp_out.hdr  <= answer_out_hdr;
      rsp_out.data <= '0;
    end else if (trk_answer_take) begin
      rsp_out.hdr  <= trk_answer_hdr;
      rsp_out.data <= trk_answer_data;
    end
  end

  // Memory reads
  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      mem.read_valid <= 1'b0;
    end else if (!mem.read_valid || mem.read_ready) begin
      mem.read_valid <= read_valid;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (read_take) begin
      mem.read_addr <= read_addr;
      mem.read_id   <= MEM_ID_BITS'(read_index);
    end
  end

  assign read_take = read_valid && (!mem.read_valid || mem.read_ready);

  // Memory writes: trackers and writeback slots take turns
  logic write_load;
  logic prefer_slot;

  assign write_load = !mem.write_valid || mem.write_ready;
  assign slot_write_take = write_load && slot_write_valid && (prefer_slot || !trk_write_valid);
  assign trk_write_take = write_load && trk_write_valid && !slot_write_take;

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      mem.write_valid <= 1'b0;
      prefer_slot <= 1'b0;
    end else begin
      if (write_load) begin
        mem.write_valid <= slot_write_valid || trk_write_valid;
      end
      if (slot_write_take) begin
        prefer_slot <= 1'b0;
      end else if (trk_write_take) begin
        prefer_slot <= 1'b1;
      end
    end
  end

  assign write_accepted = mem.write_valid && mem.write_ready;

  // Open the pipeline gate ahead of arriving messages and while any stage, slot, tracker output
  // or output register holds work. The walker of the filter runs on this clock, so the gate
  // also stays open until the filter is ready.
  assign pipe_busy = rst || !ready || wake || req_in.valid || rsp_in.valid || rsp_head_valid ||
      rsp_valid || ingress_busy ||
      s1.valid || s2.valid || s3.valid || s4_write || slots_busy || complete_valid ||
      snoop_valid || read_valid || trk_write_valid || trk_answer_valid || answer_out_valid ||
      snp_out.valid || rsp_out.valid || mem.read_valid || mem.write_valid;

  always_ff @(posedge pipe_clk) begin
    if (slot_write_take) begin
      write_from_slot  <= 1'b1;
      write_slot       <= slot_write_index;
      mem.write_addr   <= slot_write_addr;
      mem.write_data   <= slot_write_data;
      mem.write_mask   <= '1;
      mem.write_poison <= slot_write_poison;
    end else if (trk_write_take) begin
      write_from_slot  <= 1'b0;
      write_tracker    <= trk_write_index;
      mem.write_addr   <= trk_write_addr;
      mem.write_data   <= trk_write_data;
      mem.write_mask   <= trk_write_mask;
      mem.write_poison <= trk_write_poison;
    end
  end

  // Error reports of the cycle, merged into one
  err_report_t report;

  always_comb begin
    report = '0;
    if (filter_ue) begin
      report = err_merge(report, err_report(ERR_FILTER_UE, s3.addr));
    end
    if (filter_ce) begin
      report = err_merge(report, err_report(ERR_FILTER_CE, s3.addr));
    end
    if (rsp_protocol_error || wb_count_error) begin
      report = err_merge(report, err_report(ERR_PROTOCOL, rsp_hdr.addr));
    end
    if (request_error) begin
      report = err_merge(report, err_report(ERR_PROTOCOL, s3.addr));
    end
    if (drop_valid) begin
      report = err_merge(report, err_report(ERR_PROTOCOL, drop_addr));
    end
  end

  // Keep the error register on the free clock, so a gate that closes never repeats a report
  always_ff @(posedge clk) begin
    if (rst) begin
      err <= '0;
    end else begin
      err <= report;
    end
  end

endmodule
