// Tag pipeline arbitration

module sp_tag_pipe_arb
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic clk,
    input logic rst,
    input logic walk_valid,

    // Operations ahead in the read, compare and decide stages, of which only
    // the kind, line and request fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t op_r,
    input pipe_op_t op_c,
    input pipe_op_t op_d,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scrub of a corrected tag
    input  logic       scrub_valid,
    input  line_addr_t scrub_addr,
    input  way_t       scrub_way,
    input  tag_word_t  scrub_word,
    output logic       scrub_take,

    // Tracker passes
    input  tracker_mask_t                          pass_request,
    input  pipe_op_t       [TRACKERS_PER_BANK-1:0] pass_op,
    output logic                                   pass_issue_valid,
    output tracker_index_t                         pass_issue_index,
    input  logic                                   victim_free,
    output logic                                   victim_reserve,

    // Snoops from homes
    input  logic                             finish_request,
    input  pipe_op_t                         finish_op,
    output logic                             finish_issue,
    input  snoop_mask_t                      snoop_ready,
    input  line_addr_t   [SNOOP_ENTRIES-1:0] snoop_addr,
    input  logic         [SNOOP_ENTRIES-1:0] snoop_inv,
    input  node_id_t     [SNOOP_ENTRIES-1:0] snoop_home,
    input  txn_t         [SNOOP_ENTRIES-1:0] snoop_home_txn,
    output logic                             snoop_issue_valid,
    output snoop_index_t                     snoop_issue_index,

    // Conflict queue replays
    input  cq_mask_t                    queue_ready,
    input  core_req_t [ CQ_ENTRIES-1:0] queue_req,
    input  logic      [CQ_INDEX_BITS:0] queue_free_count,
    output cq_mask_t                    queue_eligible,
    input  cq_mask_t                    queue_oldest,
    output logic                        queue_issue_valid,
    output cq_index_t                   queue_issue_index,

    // Flush walker passes
    input  logic       flush_request,
    input  line_addr_t flush_addr,
    input  logic       flush_clear,
    output logic       flush_issue,

    // New requests and hints
    input  logic       [NUM_CORES-1:0] head_valid,
    input  core_req_t  [NUM_CORES-1:0] head,
    output logic       [NUM_CORES-1:0] head_pop,
    input  logic       [NUM_CORES-1:0] hint_valid,
    input  line_addr_t [NUM_CORES-1:0] hint_addr,
    output logic       [NUM_CORES-1:0] hint_pop,
    input  core_mask_t                 engine_hold,

    output pipe_op_t op_a
);

  localparam int SET_BITS = cfg_set_bits(SIZE);
  localparam int BANK_BITS = cfg_bank_bits(SIZE);
  localparam int IN_FLIGHT_BITS = 2;

  // Field helpers take a whole line address and read only their own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_index(line_addr_t addr);
    return set_t'(addr[BANK_BITS+:SET_BITS]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Same-set operations wait until the one ahead has passed its decide
  // stage, so a lookup always reads the tags, directory and replacement bits
  // that the operation ahead wrote, and sees its tracker.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic set_hazard(line_addr_t addr, pipe_op_t read_op, pipe_op_t compare_op);
    return (read_op.valid && (read_op.kind != PASS_REPLY) &&
            (set_index(read_op.addr) == set_index(addr))) ||
        (compare_op.valid && (compare_op.kind != PASS_REPLY) &&
         (set_index(compare_op.addr) == set_index(addr)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [IN_FLIGHT_BITS-1:0] new_in_flight;
  logic                      queue_room;

  always_comb begin
    new_in_flight = '0;
    if (op_r.valid && (op_r.kind == PASS_LOOKUP) && !op_r.from_queue &&
        (op_r.req.op != CORE_EVICT_CLEAN)) begin
      new_in_flight = new_in_flight + 1'b1;
    end
    if (op_c.valid && (op_c.kind == PASS_LOOKUP) && !op_c.from_queue &&
        (op_c.req.op != CORE_EVICT_CLEAN)) begin
      new_in_flight = new_in_flight + 1'b1;
    end
    if (op_d.valid && (op_d.kind == PASS_LOOKUP) && !op_d.from_queue &&
        (op_d.req.op != CORE_EVICT_CLEAN)) begin
      new_in_flight = new_in_flight + 1'b1;
    end
  end

  assign queue_room = queue_free_count > (CQ_INDEX_BITS + 1)'(new_in_flight);

  // Candidates
  logic                          scrub_ok;
  tracker_mask_t                 tracker_ok;
  logic                          finish_ok;
  snoop_mask_t                   snoop_ok;
  logic          [NUM_CORES-1:0] new_ok;
  logic          [NUM_CORES-1:0] hint_ok;

  always_comb begin
    scrub_ok = scrub_valid && !set_hazard(scrub_addr, op_r, op_c) && !walk_valid;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      tracker_ok[t] = pass_request[t] && !walk_valid &&
          ((pass_op[t].kind == PASS_REPLY) || !set_hazard(pass_op[t].addr, op_r, op_c)) &&
          (!pass_op[t].victim_read || victim_free);
    end
    finish_ok = finish_request && !walk_valid && !set_hazard(finish_op.addr, op_r, op_c);
    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      snoop_ok[e] = snoop_ready[e] && !walk_valid && !set_hazard(snoop_addr[e], op_r, op_c);
    end
    for (int e = 0; e < CQ_ENTRIES; e++) begin
      queue_eligible[e] = queue_ready[e] && !walk_valid &&
          !set_hazard(queue_req[e].addr, op_r, op_c) && !engine_hold[queue_req[e].core];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      new_ok[c] = head_valid[c] && queue_room && !walk_valid &&
          !set_hazard(head[c].addr, op_r, op_c) && !engine_hold[c];
      hint_ok[c] = hint_valid[c] && !walk_valid && !set_hazard(hint_addr[c], op_r, op_c);
    end
  end

  // Round robin within each class
  tracker_mask_t                 tracker_grant;
  snoop_mask_t                   snoop_grant;
  logic                          take_finish;
  logic                          take_snoop;
  logic                          ahead_of_queue;
  logic          [NUM_CORES-1:0] new_grant;
  logic          [NUM_CORES-1:0] hint_grant;
  logic                          take_tracker;
  logic                          take_queue;
  logic                          take_new;
  logic                          take_hint;
  logic                          take_flush;

  assign take_tracker = !scrub_ok && (|tracker_ok);
  assign take_finish = !scrub_ok && !(|tracker_ok) && finish_ok;
  assign take_snoop = !scrub_ok && !(|tracker_ok) && !finish_ok && (|snoop_ok);
  assign ahead_of_queue = scrub_ok || (|tracker_ok) || finish_ok || (|snoop_ok);
  assign take_queue = !ahead_of_queue && (|queue_eligible);
  assign take_new = !ahead_of_queue && !(|queue_eligible) && !take_flush && (|new_ok);
  assign take_hint = !ahead_of_queue && !(|queue_eligible) && !take_flush && !(|new_ok) &&
      (|hint_ok);

  // The walker and new requests take turns when both wait
  logic flush_ok;
  logic flush_turn;

  assign flush_ok = flush_request && !walk_valid && !set_hazard(flush_addr, op_r, op_c);
  assign take_flush = !ahead_of_queue && !(|queue_eligible) && flush_ok &&
      (flush_turn || !((|new_ok) || (|hint_ok)));

  always_ff @(posedge clk) begin
    if (rst) begin
      flush_turn <= 1'b0;
    end else if (take_flush) begin
      flush_turn <= 1'b0;
    end else if (flush_ok && !ahead_of_queue && !(|queue_eligible)) begin
      flush_turn <= 1'b1;
    end
  end

  sp_rr_arb #(
      .N(SNOOP_ENTRIES)
  ) u_snoop_arb (
      .clk    (clk),
      .rst    (rst),
      .request(snoop_ok),
      .accept (take_snoop),
      .grant  (snoop_grant)
  );

  sp_rr_arb #(
      .N(TRACKERS_PER_BANK)
  ) u_tracker_arb (
      .clk    (clk),
      .rst    (rst),
      .request(tracker_ok),
      .accept (take_tracker),
      .grant  (tracker_grant)
  );

  sp_rr_arb #(
      .N(NUM_CORES)
  ) u_new_arb (
      .clk    (clk),
      .rst    (rst),
      .request(new_ok),
      .accept (take_new),
      .grant  (new_grant)
  );

  sp_rr_arb #(
      .N(NUM_CORES)
  ) u_hint_arb (
      .clk    (clk),
      .rst    (rst),
      .request(hint_ok),
      .accept (take_hint),
      .grant  (hint_grant)
  );

  // Build the issued operation
  always_comb begin
    op_a              = '0;
    head_pop          = '0;
    hint_pop          = '0;
    queue_issue_valid = 1'b0;
    queue_issue_index = '0;
    pass_issue_valid  = 1'b0;
    pass_issue_index  = '0;
    scrub_take        = 1'b0;
    victim_reserve    = 1'b0;
    finish_issue      = 1'b0;
    snoop_issue_valid = 1'b0;
    snoop_issue_index = '0;
    flush_issue       = take_flush;

    if (scrub_ok) begin
      scrub_take      = 1'b1;
      op_a.valid      = 1'b1;
      op_a.kind       = PASS_SCRUB;
      op_a.addr       = scrub_addr;
      op_a.way        = scrub_way;
      op_a.scrub_word = scrub_word;
    end

    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (take_tracker && tracker_grant[t]) begin
        op_a             = pass_op[t];
        op_a.valid       = 1'b1;
        op_a.tracker     = tracker_index_t'(t);
        pass_issue_valid = 1'b1;
        pass_issue_index = tracker_index_t'(t);
        victim_reserve   = pass_op[t].victim_read;
      end
    end

    if (take_finish) begin
      op_a         = finish_op;
      finish_issue = 1'b1;
    end

    for (int e = 0; e < SNOOP_ENTRIES; e++) begin
      if (take_snoop && snoop_grant[e]) begin
        op_a.valid          = 1'b1;
        op_a.kind           = PASS_SNOOP;
        op_a.addr           = snoop_addr[e];
        op_a.snoop_index    = snoop_index_t'(e);
        op_a.snoop_inv      = snoop_inv[e];
        op_a.snoop_home     = snoop_home[e];
        op_a.snoop_home_txn = snoop_home_txn[e];
        snoop_issue_valid   = 1'b1;
        snoop_issue_index   = snoop_index_t'(e);
      end
    end

    for (int e = 0; e < CQ_ENTRIES; e++) begin
      if (take_queue && queue_oldest[e]) begin
        op_a.valid        = 1'b1;
        op_a.kind         = PASS_LOOKUP;
        op_a.addr         = queue_req[e].addr;
        op_a.req          = queue_req[e];
        op_a.from_queue   = 1'b1;
        op_a.cq_index     = cq_index_t'(e);
        queue_issue_valid = 1'b1;
        queue_issue_index = cq_index_t'(e);
      end
    end

    if (take_flush) begin
      op_a.valid     = 1'b1;
      op_a.kind      = PASS_FLUSH;
      op_a.addr      = flush_addr;
      op_a.tag_write = flush_clear;
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      if (take_new && new_grant[c]) begin
        op_a.valid  = 1'b1;
        op_a.kind   = PASS_LOOKUP;
        op_a.addr   = head[c].addr;
        op_a.req    = head[c];
        head_pop[c] = 1'b1;
      end
      if (take_hint && hint_grant[c]) begin
        op_a.valid    = 1'b1;
        op_a.kind     = PASS_LOOKUP;
        op_a.addr     = hint_addr[c];
        op_a.req.core = core_id_t'(c);
        op_a.req.op   = CORE_EVICT_CLEAN;
        op_a.req.addr = hint_addr[c];
        hint_pop[c]   = 1'b1;
      end
    end
  end

endmodule
