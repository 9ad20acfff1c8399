// Cache bank checker

module sp_bank_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic [NUM_CORES-1:0] req_ready,

    // WbDirty data into the writeback data slots and the data array
    input logic     [NUM_CORES-1:0] req_valid,
    input core_op_e [NUM_CORES-1:0] req_op,
    input poison_t  [NUM_CORES-1:0] req_poison,
    input wb_slot_t [NUM_CORES-1:0] slot_given,
    input logic                     wb_data_write,
    input wb_slot_t                 wb_data_slot,
    input poison_t                  wb_data_poison,

    input logic      rsp_valid,
    input logic      rsp_ready,
    input rsp_item_t rsp_item,

    input logic       home_req_valid,
    input logic       home_req_ready,
    input msg_hdr_t   home_req_hdr,
    input logic       home_rsp_valid,
    input logic       home_rsp_ready,
    input msg_hdr_t   home_rsp_hdr,
    input line_data_t home_rsp_data,

    input logic                             engine_valid,
    input logic                             engine_ready,
    input logic       [ENGINE_TAG_BITS-1:0] engine_tag,
    input line_addr_t                       engine_addr,
    input core_mask_t                       engine_cores,

    input logic       push_valid,
    input logic       push_ready,
    input line_addr_t push_addr,
    input line_data_t push_data,

    // Writeback buffer reservations and where the bank keeps them
    input logic reserve_valid,
    input logic reserve_allow,
    input logic release_valid,
    input logic reserve_stock,
    input logic victim_reserved,
    input logic victim_valid,

    input logic      err_valid,
    input err_kind_e err_kind,

    input logic       clean_victim_valid,
    input line_addr_t clean_victim_addr,

    // Conflict queue waits and what they wait on
    input cq_mask_t                                    queue_valid,
    input logic           [       CQ_ENTRIES-1:0][1:0] queue_state,
    input wait_e          [       CQ_ENTRIES-1:0]      queue_wait,
    input tracker_index_t [       CQ_ENTRIES-1:0]      queue_tracker,
    input core_req_t      [       CQ_ENTRIES-1:0]      queue_req,
    input tracker_mask_t                               tracker_busy,
    input line_addr_t     [TRACKERS_PER_BANK-1:0]      tracker_addr,
    input tracker_mask_t                               tracker_victim_valid,
    input line_addr_t     [TRACKERS_PER_BANK-1:0]      tracker_victim_addr,
    input logic           [  FULL_WB_ENTRIES-1:0]      wb_entry_valid,
    input line_addr_t     [  FULL_WB_ENTRIES-1:0]      wb_entry_addr,
    input logic           [                  1:0]      victim_hold_valid,
    input line_addr_t     [                  1:0]      victim_hold_addr,
    input logic                                        wb_done_valid,
    input line_addr_t                                  wb_done_addr,
    input logic                                        snoop_worker_active,
    input logic           [       WAY_GROUPS-1:0]      group_enable,

    // Snoops bound to trackers and their answers
    input logic                                        snoop_rsp_valid,
    input logic                                        snoop_rsp_ready,
    input line_addr_t                                  snoop_rsp_addr,
    input tracker_t       [TRACKERS_PER_BANK-1:0]      trackers,
    input logic           [    SNOOP_ENTRIES-1:0][2:0] snoop_state,
    input logic           [    SNOOP_ENTRIES-1:0]      snoop_bound,
    input tracker_index_t [    SNOOP_ENTRIES-1:0]      snoop_tracker,
    input line_addr_t     [    SNOOP_ENTRIES-1:0]      snoop_addr,
    input logic                                        snoop_lookup,
    input snoop_outcome_e                              snoop_outcome,
    input tracker_index_t                              snoop_decide_tracker,
    input line_addr_t                                  snoop_decide_addr,

    /* verilator lint_off UNUSEDSIGNAL */
    // Snoop lookup and flush state read by the cover groups
    input logic                                        lookup_snoop,
    input logic                                        lookup_hit,
    input dir_t                                        lookup_dir,
    input logic                                        lookup_inv,
    input logic                                        lookup_held,
    input logic                                        lookup_backoff,
    input logic                                        lookup_wb_held,
    input home_state_e                                 lookup_home,
    input logic                                        lookup_error,
    input way_mask_t                                   walk_ways,
    input logic                                        queue_full
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [1:0] ENTRY_WAIT = 2'd0;

  // A WbDirty written to the array carries the poison its core sent
  poison_t slot_poison[WB_SLOTS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (req_valid[c] && req_ready[c] && req_op[c] == CORE_WB_DIRTY) begin
        slot_poison[slot_given[c]] <= req_poison[c];
      end
    end
  end

  wb_data_poison_kept :
  assert property (@(posedge clk) disable iff (rst)
      wb_data_write |-> wb_data_poison == slot_poison[wb_data_slot])
  else $error("WbDirty written with poison %b, its core sent %b", wb_data_poison,
              slot_poison[wb_data_slot]);
  localparam logic [2:0] SNOOP_FREE = 3'd0;

  // Outputs hold until taken
  rsp_stable :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_item
  ))
  else $error("bank response changed before it was taken");

  home_req_stable :
  assert property (@(posedge clk) disable iff (rst)
      home_req_valid && !home_req_ready |=> home_req_valid && $stable(
      home_req_hdr
  ))
  else $error("home request changed before it was taken");

  engine_stable :
  assert property (@(posedge clk) disable iff (rst)
      engine_valid && !engine_ready |=> engine_valid && $stable(
      {engine_tag, engine_addr, engine_cores}
  ))
  else $error("engine request changed before it was taken");

  push_stable :
  assert property (@(posedge clk) disable iff (rst)
      push_valid && !push_ready |=> push_valid && $stable(
      {push_addr, push_data}
  ))
  else $error("writeback push changed before it was taken");

  // Count the reservations that the buffer holds for this bank
  int reserve_owned;
  int reserve_kept;

  always_ff @(posedge clk) begin
    if (rst) begin
      reserve_owned <= 0;
    end else begin
      reserve_owned <= reserve_owned + ((reserve_valid && reserve_allow) ? 1 : 0) -
          (release_valid ? 1 : 0) - ((push_valid && push_ready) ? 1 : 0);
    end
  end

  logic tracker_waiting;

  // Find each of them in the bank: kept unused, held by a tracker, in the victim register, or
  // being given back
  always_comb begin
    reserve_kept = int'(reserve_stock) + int'(victim_reserved) + int'(victim_valid) +
        int'(release_valid);
    tracker_waiting = 1'b0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      reserve_kept += (trackers[t].busy && trackers[t].wb_held) ? 1 : 0;
      tracker_waiting |= trackers[t].busy && trackers[t].wb_wait;
    end
  end

  reservations_kept :
  assert property (@(posedge clk) disable iff (rst) reserve_owned == reserve_kept)
  else
    $error(
        "buffer counts %0d reservations for the bank, which holds %0d", reserve_owned, reserve_kept
    );

  // A request is made only while no reservation is kept, so one is never taken twice
  reserve_one_kept :
  assert property (@(posedge clk) disable iff (rst) reserve_valid |-> !reserve_stock)
  else $error("reservation requested while one is kept");

  // A refused request is made again while a tracker still waits
  reserve_asked_again :
  assert property (@(posedge clk) disable iff (rst)
      reserve_valid && !reserve_allow && tracker_waiting |=> reserve_valid)
  else $error("refused reservation request dropped while a tracker waits");

  // The bank holds Data at its input, so the source must keep it
  home_rsp_held :
  assert property (@(posedge clk) disable iff (rst)
      home_rsp_valid && !home_rsp_ready |=> home_rsp_valid && $stable(
      {home_rsp_hdr, home_rsp_data}
  ))
  else $error("home answer changed before the bank took it");

  // No request is taken before the walker has cleared the tags
  closed_until_init :
  assert property (@(posedge clk) !init_done |-> req_ready == '0)
  else $error("request taken before the tags were initialized");

  init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done)
  else $error("initialization done dropped without reset");

  err_has_kind :
  assert property (@(posedge clk) disable iff (rst) err_valid |-> err_kind != ERR_NONE)
  else $error("error report without a kind");

  // A clean victim leaves before any request for its line, so the home never
  // clears the presence of a node that holds the line again.
  logic report_tracked;
  logic victim0_tracked;

  always_comb begin
    report_tracked  = 1'b0;
    victim0_tracked = 1'b0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      // A tracker that only evicts its own line requests nothing
      if (tracker_busy[t] && (tracker_addr[t] == clean_victim_addr) &&
          !(tracker_victim_valid[t] && (tracker_victim_addr[t] == tracker_addr[t]))) begin
        report_tracked = 1'b1;
      end
      if (tracker_busy[t] && (tracker_addr[t] == home_req_hdr.victim0.addr)) begin
        victim0_tracked = 1'b1;
      end
    end
  end

  clean_victim_first :
  assert property (@(posedge clk) disable iff (rst) clean_victim_valid |-> !report_tracked)
  else $error("clean victim %h reported while a tracker requests it", clean_victim_addr);

  victim0_first :
  assert property (@(posedge clk) disable iff (rst)
      home_req_valid && home_req_hdr.victim0.valid |-> !victim0_tracked)
  else $error("request carries victim %h while a tracker requests it", home_req_hdr.victim0.addr);

  // With every group closed a group must open, because WAY_ENABLE is never 0. The queue sees an
  // opening one cycle late, so the two cycles after it still count.
  logic [WAY_GROUPS-1:0] group_enable_q;
  logic                  group_opened;
  logic                  group_waking;

  always_ff @(posedge clk) begin
    if (rst) begin
      group_enable_q <= '0;
      group_opened   <= 1'b0;
    end else begin
      group_enable_q <= group_enable;
      group_opened   <= |(group_enable & ~group_enable_q);
    end
  end

  assign group_waking = (group_enable == '0) || (|(group_enable & ~group_enable_q)) || group_opened;

  // Every waiting entry has something left that will wake it
  for (genvar e = 0; e < CQ_ENTRIES; e++) begin : gen_entry
    logic writeback_held;

    always_comb begin
      writeback_held = wb_done_valid && (wb_done_addr == queue_req[e].addr);
      for (int w = 0; w < FULL_WB_ENTRIES; w++) begin
        if (wb_entry_valid[w] && (wb_entry_addr[w] == queue_req[e].addr)) begin
          writeback_held = 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (victim_hold_valid[h] && (victim_hold_addr[h] == queue_req[e].addr)) begin
          writeback_held = 1'b1;
        end
      end
    end

    no_lost_wake :
    assert property (@(posedge clk) disable iff (rst)
        queue_valid[e] && (queue_state[e] == ENTRY_WAIT) |->
        ((queue_wait[e] == WAIT_TRACKER) && tracker_busy[queue_tracker[e]]) ||
        ((queue_wait[e] == WAIT_ANY) && ((|tracker_busy) || snoop_worker_active || group_waking)) ||
        ((queue_wait[e] == WAIT_WB) && writeback_held))
    else
      $error(
          "conflict queue entry %0d waits on nothing (%s, tracker %0d, line %h)",
          e,
          queue_wait[e].name(),
          queue_tracker[e],
          queue_req[e].addr
      );
  end

  // A tracker owes an answer from the Retry that releases a snoop it holds, or
  // from a snoop answered while it backs off, until a SnpRsp of its line leaves.
  // Its resend must not leave the bank meanwhile.
  for (genvar t = 0; t < TRACKERS_PER_BANK; t++) begin : gen_tracker
    logic retried;
    logic held;
    logic met;
    logic answered;
    logic resent;
    logic owed;

    always_comb begin
      retried = home_rsp_valid && home_rsp_ready && (home_rsp_hdr.msg_type == MSG_RETRY) &&
          (tracker_index_t'(home_rsp_hdr.txn) == tracker_index_t'(t)) && trackers[t].busy &&
          (trackers[t].home == HOME_SENT);
      held = snoop_lookup && (snoop_outcome == SNOOP_HOLD) &&
          (snoop_decide_tracker == tracker_index_t'(t)) && (snoop_decide_addr == trackers[t].addr);
      for (int e = 0; e < SNOOP_ENTRIES; e++) begin
        if ((snoop_state[e] != SNOOP_FREE) && snoop_bound[e] &&
            (snoop_tracker[e] == tracker_index_t'(t)) && (snoop_addr[e] == trackers[t].addr)) begin
          held = 1'b1;
        end
      end
      met = snoop_lookup && ((snoop_outcome == SNOOP_ANSWER) || (snoop_outcome == SNOOP_WORK)) &&
          trackers[t].busy && (trackers[t].home == HOME_BACKOFF) &&
          (snoop_decide_addr == trackers[t].addr);
      answered = snoop_rsp_valid && snoop_rsp_ready && (snoop_rsp_addr == trackers[t].addr);
      resent = home_req_valid && home_req_ready &&
          (tracker_index_t'(home_req_hdr.txn) == tracker_index_t'(t));
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        owed <= 1'b0;
      end else if ((retried && held) || met) begin
        owed <= 1'b1;
      end else if (answered) begin
        owed <= 1'b0;
      end
    end

    resend_after_answer :
    assert property (@(posedge clk) disable iff (rst) resent |-> !owed)
    else
      $error(
          "tracker %0d resent %h before the answer of its snoop left the bank",
          t,
          trackers[t].addr
      );
  end

`ifdef SP_COVER
  // Snoop handler rows at the lookup, apart from lookups that replay after a tag error
  typedef enum logic [3:0] {
    SNOOP_ROW_NONE,
    SNOOP_ROW_S1,
    SNOOP_ROW_S2,
    SNOOP_ROW_S3,
    SNOOP_ROW_S4,
    SNOOP_ROW_S5,
    SNOOP_ROW_S6,
    SNOOP_ROW_S7,
    SNOOP_ROW_S8,
    SNOOP_ROW_S9
  } snoop_row_e;

  snoop_row_e snoop_row;
  logic       snoop_before_fill;
  logic       held_released_backoff;
  logic       held_released_fill;
  logic       victim_in_walk;
  logic [SNOOP_ENTRIES-1:0][2:0] snoop_state_q;

  // Classify the snoop lookup of this cycle
  always_comb begin
    snoop_row = SNOOP_ROW_NONE;
    if (lookup_snoop && !lookup_error) begin
      if (lookup_held) begin
        snoop_row = SNOOP_ROW_S1;
      end else if (lookup_wb_held) begin
        snoop_row = SNOOP_ROW_S3;
      end else if (!lookup_hit) begin
        snoop_row = SNOOP_ROW_S2;
      end else begin
        case (lookup_dir.state)
          STATE_S: snoop_row = lookup_inv ? SNOOP_ROW_S5 : SNOOP_ROW_S4;
          STATE_E: snoop_row = lookup_inv ? SNOOP_ROW_S7 : SNOOP_ROW_S6;
          STATE_M: snoop_row = lookup_inv ? SNOOP_ROW_S9 : SNOOP_ROW_S8;
          default: snoop_row = SNOOP_ROW_NONE;
        endcase
      end
    end
    snoop_before_fill = lookup_snoop && !lookup_error && lookup_held && lookup_home == HOME_SENT;
  end

  // Find held snoops released, by the state of their tracker
  always_ff @(posedge clk) begin
    snoop_state_q <= snoop_state;
  end

  always_comb begin
    held_released_backoff = 1'b0;
    held_released_fill = 1'b0;
    for (int i = 0; i < SNOOP_ENTRIES; i++) begin
      if (snoop_state_q[i] == 3'd3 && snoop_state[i] != 3'd3) begin
        if (trackers[snoop_tracker[i]].home == HOME_BACKOFF) held_released_backoff = 1'b1;
        else held_released_fill = 1'b1;
      end
    end
  end

  // Find a tracker whose victim sits in a way being walked
  always_comb begin
    victim_in_walk = 1'b0;
    for (int t = 0; t < TRACKERS_PER_BANK; t++) begin
      if (trackers[t].busy && trackers[t].victim != VICTIM_NONE && walk_ways[trackers[t].way])
        victim_in_walk = 1'b1;
    end
  end

  covergroup bank_snoop_rows_cg @(posedge clk iff !rst);
    row: coverpoint snoop_row {
      bins s1 = {SNOOP_ROW_S1};
      bins s2 = {SNOOP_ROW_S2};
      bins s3 = {SNOOP_ROW_S3};
      bins s4 = {SNOOP_ROW_S4};
      bins s5 = {SNOOP_ROW_S5};
      bins s6 = {SNOOP_ROW_S6};
      bins s7 = {SNOOP_ROW_S7};
      bins s8 = {SNOOP_ROW_S8};
      bins s9 = {SNOOP_ROW_S9};
    }
  endgroup

  // Requester rows seen in the bank, corner cases and full resources
  covergroup bank_events_cg @(posedge clk iff !rst);
    t6_held_snoop_on_retry: coverpoint held_released_backoff {bins hit = {1'b1};}
    t7_snoop_held: coverpoint lookup_snoop && lookup_held {bins hit = {1'b1};}
    t10_snoop_in_backoff: coverpoint lookup_snoop && !lookup_error && lookup_backoff {
      bins hit = {1'b1};
    }
    t11_held_snoop_after_fill: coverpoint held_released_fill {bins hit = {1'b1};}
    t12_protocol_error: coverpoint err_valid && err_kind == ERR_PROTOCOL {bins hit = {1'b1};}
    snoop_before_fill_case: coverpoint snoop_before_fill {bins hit = {1'b1};}
    way_shutdown_victim_case: coverpoint victim_in_walk {bins hit = {1'b1};}
    trackers_full: coverpoint &tracker_busy {bins hit = {1'b1};}
    conflict_queue_full: coverpoint queue_full {bins hit = {1'b1};}
  endgroup

  bank_snoop_rows_cg bank_snoop_rows = new();
  bank_events_cg     bank_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_bank sp_bank_checker u_sp_bank_checker (
    .clk               (clk),
    .rst               (rst),
    .init_done         (init_done),
    .req_ready         (req.ready),
    .req_valid         (req.valid),
    .req_op            (req.op),
    .req_poison        (req.poison),
    .slot_given        (u_input.slot_given),
    .wb_data_write     (u_pipe.is_lookup && u_pipe.decide_data_write),
    .wb_data_slot      (u_pipe.slot_read),
    .wb_data_poison    (data_if.request_poison),
    .rsp_valid         (rsp.valid),
    .rsp_ready         (rsp.ready),
    .rsp_item          ({rsp.core, rsp.txn, rsp.kind, rsp.state, rsp.error, rsp.poison, rsp.data}),
    .home_req_valid    (home_req.valid),
    .home_req_ready    (home_req.ready),
    .home_req_hdr      (home_req.hdr),
    .home_rsp_valid    (home_rsp.valid),
    .home_rsp_ready    (home_rsp.ready),
    .home_rsp_hdr      (home_rsp.hdr),
    .home_rsp_data     (home_rsp.data),
    .engine_valid      (engine.request_valid),
    .engine_ready      (engine.request_ready),
    .engine_tag        (engine.request_tag),
    .engine_addr       (engine.request_addr),
    .engine_cores      (engine.request_cores),
    .push_valid        (wb.push_valid),
    .push_ready        (wb.push_ready),
    .push_addr         (wb.push_addr),
    .push_data         (wb.push_data),
    .reserve_valid     (wb.reserve_valid),
    .reserve_allow     (wb.reserve_allow),
    .release_valid     (wb.release_valid),
    .reserve_stock     (u_victim.reserve_stock),
    .victim_reserved   (u_victim.reserved),
    .victim_valid      (u_victim.valid),
    .err_valid         (err.valid),
    .err_kind          (err.kind),
    .clean_victim_valid(clean_victim_valid),
    .clean_victim_addr (clean_victim_addr),
    .queue_valid       (queue_valid),
    .queue_state       (u_queue.entry_state),
    .queue_wait        (u_queue.entry_wait),
    .queue_tracker     (u_queue.entry_tracker),
    .queue_req         (queue_req),
    .tracker_busy      (tracker_busy),
    .tracker_addr      (tracker_addr),
    .tracker_victim_valid(tracker_victim_valid),
    .tracker_victim_addr(tracker_victim_addr),
    .wb_entry_valid    (wb.entry_valid),
    .wb_entry_addr     (wb.entry_addr),
    .victim_hold_valid (victim_hold_valid),
    .victim_hold_addr  (victim_hold_addr),
    .wb_done_valid     (wb.done_valid),
    .wb_done_addr      (wb.done_addr),
    .snoop_worker_active(worker_active),
    .group_enable      (cfg.way_group_enable),
    .snoop_rsp_valid   (snoop_rsp.valid),
    .snoop_rsp_ready   (snoop_rsp.ready),
    .snoop_rsp_addr    (snoop_rsp.hdr.addr),
    .trackers          (trackers),
    .snoop_state       (u_snoop.entry_state),
    .snoop_bound       (u_snoop.entry_bound),
    .snoop_tracker     (u_snoop.entry_tracker),
    .snoop_addr        (snoop_addr),
    .snoop_lookup      (snoop_decide_valid),
    .snoop_outcome     (snoop_outcome),
    .snoop_decide_tracker(snoop_tracker),
    .snoop_decide_addr (snoop_addr[snoop_decide_index]),
    .lookup_snoop      (u_pipe.u_snoop.lookup),
    .lookup_hit        (u_pipe.u_snoop.hit),
    .lookup_dir        (u_pipe.u_snoop.hit_dir),
    .lookup_inv        (u_pipe.u_snoop.op.snoop_inv),
    .lookup_held       (u_pipe.u_snoop.line_held),
    .lookup_backoff    (u_pipe.u_snoop.line_backoff),
    .lookup_wb_held    (u_pipe.u_snoop.wb_held),
    .lookup_home       (u_pipe.u_snoop.line_home),
    .lookup_error      ((|u_pipe.u_snoop.tag_ue) || u_pipe.u_snoop.tag_ce || u_pipe.u_snoop.dir_ue),
    .walk_ways         (walk_ways),
    .queue_full        (u_pipe.queue_free_count == '0)
);
`endif
