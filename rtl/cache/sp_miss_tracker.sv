// Miss tracker slice of one bank

module sp_miss_tracker
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter int BANK    = 0,
    parameter bit RING_EN = 1'b1
) (
    input logic     clk,
    input logic     rst,
    input logic     test_enable,
    input cfg_t     cfg,
    input node_id_t node_id,
    input logic     enable,

    // Tag pipeline actions
    input logic           alloc_valid,
    input tracker_index_t alloc_index,
    input tracker_alloc_t alloc,
    input logic           merge_valid,
    input tracker_index_t merge_index,
    input core_id_t       merge_core,
    input core_txn_t      merge_txn,
    input logic           pass_issue_valid,
    input tracker_index_t pass_issue_index,
    input logic           pass_end_valid,
    input tracker_index_t pass_end_index,
    input pass_e          pass_end_kind,
    input logic           pass_end_abort,
    input core_id_t       pass_end_core,
    input logic           hit_fill_valid,
    input core_id_t       hit_fill_core,
    input logic           home_consume,

    // Writeback buffer reservations for victims that may be dirty
    input  logic wb_allow,
    output logic wb_reserve,
    output logic wb_wanted,
    output logic wb_release,

    // Tracker state for the tag pipeline
    output tracker_t        [TRACKERS_PER_BANK-1:0] trackers,
    output tracker_mask_t                           tracker_busy,
    output line_addr_t      [TRACKERS_PER_BANK-1:0] tracker_addr,
    output way_t            [TRACKERS_PER_BANK-1:0] tracker_way,
    output tracker_mask_t                           tracker_victim_valid,
    output line_addr_t      [TRACKERS_PER_BANK-1:0] tracker_victim_addr,
    output tracker_mask_t                           tracker_mergeable,
    output tracker_mask_t                           tracker_complete,
    output tracker_mask_t                           pass_request,
    output pipe_op_t        [TRACKERS_PER_BANK-1:0] pass_op,
    output dir_t            [TRACKERS_PER_BANK-1:0] install_dir,
    output core_id_t        [TRACKERS_PER_BANK-1:0] install_core,
    output core_txn_t       [TRACKERS_PER_BANK-1:0] install_txn,
    output core_fill_kind_e [TRACKERS_PER_BANK-1:0] install_kind,
    output state_e          [TRACKERS_PER_BANK-1:0] install_state,

    // Coherence engine events
    input tracker_mask_t engine_sent,
    input tracker_mask_t victim_sent,
    input tracker_mask_t engine_done,
    input core_mask_t    engine_shared,
    input logic          engine_dirty,
    input tracker_mask_t victim_done,
    input logic          victim_dirty,

    // Cores with no hit fill waiting for its acknowledgment
    output core_mask_t fills_clear,

    // Core fill acknowledgments
    input logic      [NUM_CORES-1:0] ack_valid,
    input core_txn_t [NUM_CORES-1:0] ack_txn,

    // Snoops from homes
    input  tracker_mask_t snoop_block,
    input  tracker_mask_t snoop_lost,
    output tracker_mask_t snoop_release,

    sp_msg_if.source home_req,
    sp_msg_if.sink   home_rsp,

    output err_report_t protocol_err,
    output logic        busy
);

  // Entries
  tracker_mask_t want_retire;
  tracker_mask_t want_install;
  tracker_mask_t want_reply;
  tracker_mask_t want_home;
  tracker_mask_t home_sent;
  tracker_mask_t home_retry;
  tracker_mask_t home_grant;
  tracker_mask_t home_data;
  tracker_mask_t home_fail;
  core_mask_t    [TRACKERS_PER_BANK-1:0] ack;
  core_mask_t    [TRACKERS_PER_BANK-1:0] ack_handoff;
  tracker_mask_t wb_grant;

  for (genvar t = 0; t < TRACKERS_PER_BANK; t++) begin : gen_entry
    sp_miss_tracker_entry u_entry (
        .clk           (clk),
        .rst           (rst),
        .test_enable   (test_enable),
        .cfg           (cfg),
        .alloc_valid   (alloc_valid && (alloc_index == tracker_index_t'(t))),
        .alloc         (alloc),
        .merge_valid   (merge_valid && (merge_index == tracker_index_t'(t))),
        .merge_core    (merge_core),
        .merge_txn     (merge_txn),
        .home_sent     (home_sent[t]),
        .home_retry    (home_retry[t]),
        .home_reserved (home_rsp.hdr.reserved),
        .home_grant    (home_grant[t]),
        .home_data     (home_data[t]),
        .home_state    (home_rsp.hdr.state),
        .home_error    (home_rsp.hdr.error),
        .home_fail     (home_fail[t]),
        .engine_sent   (engine_sent[t]),
        .victim_sent   (victim_sent[t]),
        .engine_done   (engine_done[t]),
        .engine_shared (engine_shared),
        .engine_dirty  (engine_dirty),
        .victim_done   (victim_done[t]),
        .victim_dirty  (victim_dirty),
        .pass_issue    (pass_issue_valid && (pass_issue_index == tracker_index_t'(t))),
        .pass_end      (pass_end_valid && (pass_end_index == tracker_index_t'(t))),
        .pass_end_kind (pass_end_kind),
        .pass_end_abort(pass_end_abort),
        .pass_end_core (pass_end_core),
        .wb_grant      (wb_grant[t]),
        .ack           (ack[t]),
        .snoop_block   (snoop_block[t]),
        .snoop_lost    (snoop_lost[t]),
        .tracker       (trackers[t]),
        .complete      (tracker_complete[t]),
        .ack_handoff   (ack_handoff[t]),
        .want_retire   (want_retire[t]),
        .want_install  (want_install[t]),
        .want_reply    (want_reply[t]),
        .want_home     (want_home[t]),
        .pass_op       (pass_op[t]),
        .install_dir   (install_dir[t]),
        .install_core  (install_core[t]),
        .install_txn   (install_txn[t]),
        .install_kind  (install_kind[t]),
        .install_state (install_state[t])
    );

    assign tracker_busy[t]         = trackers[t].busy;
    assign tracker_addr[t]         = trackers[t].addr;
    assign tracker_way[t]          = trackers[t].way;
    assign tracker_victim_valid[t] = trackers[t].busy && (trackers[t].victim != VICTIM_NONE);
    assign tracker_victim_addr[t]  = trackers[t].victim_addr;
    assign tracker_mergeable[t]    = trackers[t].busy && trackers[t].merge_open;
    assign pass_request[t]         = want_retire[t] || want_install[t] || want_reply[t];
  end

  // ---------------------------------------------------------------------
  // Writeback buffer reservations

  tracker_mask_t wb_waiting;
  tracker_mask_t wb_pick;

  always_comb begin
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      wb_waiting[t] = trackers[t].busy && trackers[t].wb_wait;
    end
  end

  sp_rr_arb #(
      .N(TRACKERS_PER_BANK)
  ) u_wb_arb (
      .clk    (clk),
      .rst    (rst),
      .request(wb_waiting),
      .accept (wb_reserve),
      .grant  (wb_pick)
  );

  assign wb_reserve = wb_allow && (|wb_waiting);
  assign wb_grant   = wb_reserve ? wb_pick : '0;
  assign wb_wanted  = |(wb_waiting & ~wb_grant);

  // A retire pass with nothing to push gives its reservation back
  assign wb_release = pass_issue_valid && (pass_op[pass_issue_index].kind == PASS_RETIRE) &&
      trackers[pass_issue_index].wb_held && !pass_op[pass_issue_index].victim_read;

  // ---------------------------------------------------------------------
  // Home requests, a reserved resend ahead of the others

  logic           request_valid;
  msg_hdr_t       request_hdr;
  logic           request_load;
  tracker_mask_t  home_candidates;
  tracker_mask_t  home_grant_rr;
  tracker_mask_t  reserved_ready;
  tracker_index_t home_pick;

  always_comb begin
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      reserved_ready[t] = want_home[t] && trackers[t].reserved;
    end
  end

  assign home_candidates = (|reserved_ready) ? reserved_ready : want_home;
  assign request_load    = (!request_valid || home_req.ready) && (|home_candidates);

  sp_rr_arb #(
      .N(TRACKERS_PER_BANK)
  ) u_home_arb (
      .clk    (clk),
      .rst    (rst),
      .request(home_candidates),
      .accept (request_load),
      .grant  (home_grant_rr)
  );

  always_comb begin
    home_pick = '0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (home_grant_rr[t]) begin
        home_pick = tracker_index_t'(t);
      end
    end
    home_sent = request_load ? home_grant_rr : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid <= 1'b0;
    end else if (request_load) begin
      request_valid <= 1'b1;
    end else if (home_req.ready) begin
      request_valid <= 1'b0;
    end
  end

  // Request header of the chosen tracker
  msg_hdr_t next_hdr;

  // Only the request fields of the tracker are read
  /* verilator lint_off UNUSEDSIGNAL */
  tracker_t selected;
  /* verilator lint_on UNUSEDSIGNAL */

  assign selected = trackers[home_pick];

  always_comb begin
    next_hdr                = '0;
    next_hdr.msg_type       = selected.home_type;
    next_hdr.src_node       = node_id;
    next_hdr.dst_node       = RING_EN ? home_of(selected.addr) : node_id;
    next_hdr.requester.io   = 1'b0;
    next_hdr.requester.node = node_id;
    next_hdr.txn            = txn_t'(BANK * TRACKERS_PER_BANK) + txn_t'(home_pick);
    next_hdr.addr           = selected.addr;
    next_hdr.retry_count    = selected.retry_count;
    next_hdr.reserved       = selected.reserved;
    next_hdr.victim0.valid  = RING_EN && selected.victim0;
    next_hdr.victim0.addr   = (RING_EN && selected.victim0) ? selected.victim_addr : '0;
    next_hdr.state          = STATE_I;
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_hdr <= next_hdr;
    end
  end

  assign home_req.valid = request_valid;
  assign home_req.hdr   = request_hdr;
  assign home_req.data  = '0;

  // ---------------------------------------------------------------------
  // Home answers. Data stays at the input until the install pass writes it.

  logic           data_claimed;
  logic           answer_fresh;
  tracker_index_t answer_index;
  logic           answer_expected;
  logic           answer_consume;
  msg_type_e      answer_type;

  assign answer_fresh = home_rsp.valid && !data_claimed && enable;
  assign answer_index = home_rsp.hdr.txn[TRACKER_BITS-1:0];
  assign answer_type = home_rsp.hdr.msg_type;
  assign answer_expected = (home_rsp.hdr.txn[TXN_BITS-1:TRACKER_BITS] ==
      (TXN_BITS - TRACKER_BITS)'(BANK)) && trackers[answer_index].busy &&
      (trackers[answer_index].home == HOME_SENT);

  always_comb begin
    home_retry     = '0;
    home_grant     = '0;
    home_data      = '0;
    home_fail      = '0;
    answer_consume = 1'b0;
    protocol_err   = '0;

    if (answer_fresh) begin
      if (answer_expected && (answer_type == MSG_RETRY)) begin
        home_retry[answer_index] = 1'b1;
        answer_consume           = 1'b1;
      end else if (answer_expected && (answer_type == MSG_GRANT_E) &&
                   (trackers[answer_index].home_type == MSG_UPGRADE)) begin
        home_grant[answer_index] = 1'b1;
        answer_consume           = 1'b1;
      end else if (answer_expected && (answer_type == MSG_COMP) && home_rsp.hdr.error) begin
        home_fail[answer_index] = 1'b1;
        answer_consume          = 1'b1;
      end else if (answer_expected && (answer_type == MSG_DATA)) begin
        home_data[answer_index] = 1'b1;
      end else begin
        answer_consume     = 1'b1;
        protocol_err.valid = 1'b1;
        protocol_err.kind  = ERR_PROTOCOL;
        protocol_err.addr  = home_rsp.hdr.addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      data_claimed <= 1'b0;
    end else if (home_consume) begin
      data_claimed <= 1'b0;
    end else if (|home_data) begin
      data_claimed <= 1'b1;
    end
  end

  assign home_rsp.ready = !rst && (answer_consume || home_consume);

  // ---------------------------------------------------------------------
  // Fill acknowledgments. One that no tracker waits for belongs to a hit or
  // to a miss whose tracker has completed.

  localparam int TRACKER_COUNT_BITS = $clog2(TRACKERS_PER_BANK + 1);

  logic [NUM_CORES-1:0][HIT_FILL_COUNT_BITS-1:0] hit_fills;
  logic [NUM_CORES-1:0]                          hit_ack;
  logic [NUM_CORES-1:0][ TRACKER_COUNT_BITS-1:0] handed_over;

  // Count the open acknowledgments of completed trackers per core
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      handed_over[c] = '0;
      for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
        handed_over[c] = handed_over[c] + TRACKER_COUNT_BITS'(ack_handoff[t][c]);
      end
    end
  end

  always_comb begin
    ack     = '0;
    hit_ack = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      logic matched;
      matched = 1'b0;
      for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
        if (ack_valid[c] && !matched && trackers[t].busy && trackers[t].ack_pending[c] &&
            (trackers[t].txns[c] == ack_txn[c])) begin
          ack[t][c] = 1'b1;
          matched   = 1'b1;
        end
      end
      hit_ack[c] = ack_valid[c] && !matched;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hit_fills <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic up;
        logic down;
        up   = hit_fill_valid && (hit_fill_core == core_id_t'(c));
        down = hit_ack[c] && (hit_fills[c] != '0);
        hit_fills[c] <= hit_fills[c] + HIT_FILL_COUNT_BITS'(up) +
            HIT_FILL_COUNT_BITS'(handed_over[c]) - HIT_FILL_COUNT_BITS'(down);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fills_clear[c] = hit_fills[c] == '0;
    end
  end

  // A held snoop is answered after the fill completes or when the request is retried
  assign snoop_release = tracker_complete | home_retry;

  assign busy = (|tracker_busy) || request_valid || data_claimed;

endmodule
