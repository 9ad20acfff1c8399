// One miss tracker

module sp_miss_tracker_entry
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic test_enable,

    // Each unit reads its own settings
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation and merged readers
    input logic           alloc_valid,
    input tracker_alloc_t alloc,
    input logic           merge_valid,
    input core_id_t       merge_core,
    input core_txn_t      merge_txn,

    // Home request and its answer
    input logic   home_sent,
    input logic   home_retry,
    input logic   home_reserved,
    input logic   home_grant,
    input logic   home_data,
    input state_e home_state,
    input logic   home_error,
    input logic   home_fail,

    // Coherence engine
    input logic       engine_sent,
    input logic       victim_sent,
    input logic       engine_done,
    input core_mask_t engine_shared,
    input logic       engine_dirty,
    input logic       victim_done,
    input logic       victim_dirty,

    // Pipeline passes
    input logic     pass_issue,
    input logic     pass_end,
    input pass_e    pass_end_kind,
    input logic     pass_end_abort,
    input core_id_t pass_end_core,

    // Writeback buffer entry reserved for the victim
    input logic wb_grant,

    // Core fill acknowledgments
    input core_mask_t ack,

    // Snoops from homes
    input logic snoop_block,
    input logic snoop_lost,

    output tracker_t   tracker,
    output logic       complete,
    output core_mask_t ack_handoff,
    output logic       want_retire,
    output logic       want_install,
    output logic       want_reply,
    output logic       want_home,
    output pipe_op_t   pass_op,

    // Fill outcome and first reply, read by the install pass in its decide stage
    output dir_t            install_dir,
    output core_id_t        install_core,
    output core_txn_t       install_txn,
    output core_fill_kind_e install_kind,
    output state_e          install_state
);

  tracker_t        next;
  logic            write;
  logic            entry_clk;

  // Fill outcome of the install pass
  state_e          node_state;
  core_mask_t      base_cores;
  core_mask_t      core_bit;
  core_mask_t      fill_cores;
  logic            fill_owner;
  state_e          fill_state;
  core_fill_kind_e fill_kind;
  logic            exclusive;

  assign core_bit = core_mask_t'(1) << tracker.core;

  always_comb begin
    node_state = (tracker.home != HOME_NONE) ? tracker.granted : tracker.dir.state;
    if (tracker.engine_dirty) begin
      node_state = STATE_M;
    end

    base_cores = tracker.hit ? tracker.dir.cores : '0;
    if (tracker.engine != ENGINE_NONE) begin
      base_cores = (base_cores & ~tracker.engine_cores) |
          (tracker.engine_shared & tracker.engine_cores);
    end

    exclusive = ((node_state == STATE_E) || (node_state == STATE_M)) &&
        (tracker.requesters == core_bit) && ((base_cores & ~core_bit) == '0);

    if (tracker.failed) begin
      // A failed request keeps the line as it was, less the cores it snooped
      node_state = tracker.dir.state;
      fill_cores = base_cores;
      fill_owner = 1'b0;
      fill_state = STATE_I;
      fill_kind  = CORE_FILL_ERROR;
    end else if (tracker.op == CORE_RD_SHARED) begin
      fill_cores = base_cores | tracker.requesters;
      fill_owner = exclusive;
      fill_state = exclusive ? STATE_E : STATE_S;
      fill_kind  = CORE_FILL_DATA;
    end else if (node_state == STATE_S) begin
      // A unique request granted only S is given S
      fill_cores = base_cores | core_bit;
      fill_owner = 1'b0;
      fill_state = STATE_S;
      fill_kind  = CORE_FILL_DATA;
    end else begin
      fill_cores = core_bit;
      fill_owner = 1'b1;
      fill_state = STATE_E;
      fill_kind = ((tracker.op == CORE_UPGRADE) && !tracker.granted_data) ? CORE_FILL_GRANT :
          CORE_FILL_DATA;
    end
  end

  assign install_dir   = '{state: node_state, owner: fill_owner, cores: fill_cores};
  assign install_core  = core_index(tracker.requesters);
  assign install_txn   = tracker.txns[install_core];
  assign install_kind  = fill_kind;
  assign install_state = fill_state;

  // Pass requests
  logic home_ready;
  logic engine_ready;
  logic victim_ready;

  assign home_ready = (tracker.home == HOME_NONE) || (tracker.home == HOME_DONE) ||
      (tracker.home == HOME_DATA);
  assign engine_ready = (tracker.engine == ENGINE_NONE) || (tracker.engine == ENGINE_DONE);
  assign victim_ready = (tracker.victim == VICTIM_NONE) || (tracker.victim == VICTIM_DONE);

  // A fill may take the victim's way while the victim's cores are still being
  // invalidated, unless the array holds the only copy of dirty victim data.
  // A clean victim, or one whose dirty data came back from a core, needs
  // nothing from the array, so its miss does not wait for the engine.
  logic victim_safe;

  assign victim_safe = victim_ready || !tracker.victim_dirty || tracker.victim_taken;

  assign want_retire = tracker.busy && !tracker.pass_busy && (tracker.victim == VICTIM_RETIRE) &&
      !tracker.wb_wait;
  assign want_install = tracker.busy && !tracker.pass_busy && !tracker.installed && home_ready &&
      engine_ready && victim_safe && !want_retire;
  assign want_reply = tracker.busy && !tracker.pass_busy &&
      (tracker.installed || tracker.failed) && (|tracker.reply_pending);

  // A victim that may be dirty holds a writeback buffer entry before the
  // request leaves, so its Data never waits on the ring for an entry. The
  // miss's own clean victim rides on the request while its retire pass runs.
  // Core requests for the victim wait on this tracker meanwhile, and the home
  // sends no snoop for a line it has cleared this node from.
  assign want_home = tracker.busy && (tracker.home == HOME_SEND) && !tracker.wb_wait;

  // Replies and acknowledgments left once this cycle's pass has ended
  logic       install_end;
  logic       reply_end;
  core_mask_t end_core;
  core_mask_t replies_left;
  core_mask_t acks_left;

  assign install_end = pass_end && (pass_end_kind == PASS_INSTALL) && !tracker.failed;
  assign reply_end   = pass_end && (pass_end_kind == PASS_REPLY);
  assign end_core    = pass_end_abort ? '0 : (core_mask_t'(1) << pass_end_core);

  always_comb begin
    replies_left = tracker.reply_pending;
    acks_left    = tracker.ack_pending;
    if (install_end) begin
      replies_left = tracker.requesters & ~end_core;
      acks_left    = acks_left | end_core;
    end else if (reply_end) begin
      replies_left = replies_left & ~end_core;
      if (tracker.reply_kind != CORE_FILL_ERROR) begin
        acks_left = acks_left | end_core;
      end
    end
    acks_left = acks_left & ~ack;
  end

  // Finish once the last reply has left. Open acknowledgments then go to the
  // per-core fill counts, which hold back core snoops just as this tracker
  // would, unless a snoop is held here and must see the acknowledgments.
  logic settled;
  logic last_pass;
  logic home_clear;

  assign settled = tracker.installed && !tracker.pass_busy;
  assign home_clear = (tracker.home == HOME_NONE) || (tracker.home == HOME_DONE) ||
      (install_end && (tracker.home == HOME_DATA));

  // The install or reply pass that sends the last reply frees the tracker in
  // its decide stage. The tags, directory and data are written by then, and
  // a lookup of the line reads the set only after that stage.
  assign last_pass = install_end || (reply_end && tracker.installed);

  assign complete = tracker.busy && (settled || last_pass) && home_clear &&
      (replies_left == '0) && ((acks_left == '0) || !snoop_block) && victim_ready &&
      engine_ready;

  assign ack_handoff = complete ? acks_left : '0;

  always_comb begin
    core_id_t reply_core;
    reply_core   = core_index(tracker.reply_pending);

    pass_op      = '0;
    pass_op.addr = tracker.addr;
    pass_op.way  = tracker.way;
    if (want_retire) begin
      pass_op.kind          = PASS_RETIRE;
      pass_op.addr          = tracker.victim_addr;
      // Leave the tag alone once the fill has taken the way
      pass_op.tag_write     = !(tracker.installed && !tracker.hit && !tracker.failed);
      pass_op.victim_read   = tracker.victim_dirty && !tracker.victim_taken;
      pass_op.victim_report = !tracker.victim_dirty && tracker.victim_report;
    end else if (want_install) begin
      pass_op.kind             = PASS_INSTALL;
      pass_op.tag_write        = !tracker.hit;
      pass_op.data_from_home   = tracker.home == HOME_DATA;
      pass_op.data_from_engine = (tracker.engine == ENGINE_DONE) && tracker.engine_dirty;
    end else if (want_reply) begin
      pass_op.kind       = PASS_REPLY;
      pass_op.req.core   = reply_core;
      pass_op.req.txn    = tracker.txns[reply_core];
      pass_op.req.addr   = tracker.addr;
      pass_op.fill_kind  = tracker.reply_kind;
      pass_op.fill_state = tracker.reply_state;
      pass_op.fill_error = tracker.reply_error;
    end
  end

  // Next state
  always_comb begin
    next = tracker;

    if (alloc_valid) begin
      next                  = '0;
      next.busy             = 1'b1;
      next.addr             = alloc.addr;
      next.way              = alloc.way;
      next.hit              = alloc.hit;
      next.dir              = alloc.dir;
      next.core             = alloc.core;
      next.op               = alloc.op;
      next.requesters       = alloc.recover ? '0 : (core_mask_t'(1) << alloc.core);
      next.txns[alloc.core] = alloc.txn;
      next.merge_open       = !alloc.recover && !alloc.hit && (alloc.op == CORE_RD_SHARED);
      next.home             = alloc.home_needed ? HOME_SEND : HOME_NONE;
      next.home_type        = alloc.home_type;
      next.victim0          = alloc.victim_needed && alloc.victim0;
      next.engine           = alloc.engine_needed ? ENGINE_SEND : ENGINE_NONE;
      next.engine_op        = alloc.engine_op;
      next.engine_cores     = alloc.engine_cores;
      next.victim_addr      = alloc.victim_addr;
      next.victim_cores     = alloc.victim_dir.cores;
      next.victim_dirty     = alloc.victim_dirty;
      next.victim_report    = alloc.victim_report && !alloc.victim0;
      next.wb_wait          = alloc.wb_needed;
      next.installed        = alloc.recover;
      if (!alloc.victim_needed) begin
        next.victim = VICTIM_NONE;
      end else if (alloc.victim_dir.cores != '0) begin
        next.victim = VICTIM_SNOOP;
      end else begin
        next.victim = VICTIM_RETIRE;
      end
    end else begin
      if (merge_valid) begin
        next.requesters[merge_core] = 1'b1;
        next.txns[merge_core]       = merge_txn;
      end

      // Home request
      if (home_sent) begin
        next.home    = HOME_SENT;
        next.victim0 = 1'b0;
      end
      if (home_retry) begin
        next.home = HOME_BACKOFF;
        next.backoff = cfg.retry_backoff;
        next.reserved = home_reserved;
        next.retry_count = (&tracker.retry_count) ? tracker.retry_count :
            tracker.retry_count + 1'b1;
      end else if (tracker.home == HOME_BACKOFF) begin
        // Resend only after the answer of every snoop bound to this tracker
        // has left the bank, so the resend is typed from the state that the
        // snoop left behind
        if (tracker.backoff != '0) begin
          next.backoff = tracker.backoff - 1'b1;
        end else if (!snoop_block) begin
          next.home = HOME_SEND;
        end
      end
      if (home_grant) begin
        next.home         = HOME_DONE;
        next.granted      = STATE_E;
        next.granted_data = 1'b0;
      end
      if (home_data) begin
        next.home         = HOME_DATA;
        next.granted      = home_state;
        next.granted_data = 1'b1;
        next.data_error   = home_error;
      end
      if (home_fail) begin
        // A failed request completes every requester with an error
        next.home          = HOME_DONE;
        next.failed        = 1'b1;
        next.merge_open    = 1'b0;
        next.installed     = !(tracker.hit && (tracker.engine != ENGINE_NONE));
        next.reply_pending = tracker.requesters;
        next.reply_kind    = CORE_FILL_ERROR;
        next.reply_state   = STATE_I;
        next.reply_error   = 1'b1;
      end

      // A snoop took the node's copy while the request backed off, so the
      // resend must ask for the data
      if (snoop_lost) begin
        next.hit = 1'b0;
        next.dir = '0;
        if (tracker.home_type == MSG_UPGRADE) begin
          next.home_type = MSG_RD_UNIQUE;
        end
      end

      // Coherence engine
      if (engine_sent) begin
        next.engine = ENGINE_WAIT;
      end
      if (victim_sent) begin
        next.victim = VICTIM_WAIT;
      end
      if (engine_done) begin
        next.engine        = ENGINE_DONE;
        next.engine_shared = engine_shared;
        next.engine_dirty  = engine_dirty;
      end
      if (victim_done) begin
        next.victim       = VICTIM_RETIRE;
        next.victim_taken = victim_dirty;
        next.victim_dirty = tracker.victim_dirty || victim_dirty;
      end

      // Reservation, used by the victim register load or given back by the retire pass
      if (wb_grant) begin
        next.wb_wait = 1'b0;
        next.wb_held = 1'b1;
      end
      if ((victim_done && victim_dirty) || (pass_issue && want_retire)) begin
        next.wb_held = 1'b0;
      end

      // Passes
      if (pass_issue) begin
        next.pass_busy = 1'b1;
      end
      if (pass_end) begin
        next.pass_busy = 1'b0;
        case (pass_end_kind)
          PASS_RETIRE: begin
            next.victim = VICTIM_DONE;
          end
          PASS_INSTALL: begin
            // The install pass answers one requester when the response queue has room
            next.installed  = 1'b1;
            next.merge_open = 1'b0;
            if (!tracker.failed) begin
              next.reply_pending = tracker.requesters;
              next.reply_kind    = fill_kind;
              next.reply_state   = fill_state;
              next.reply_error   = tracker.data_error;
              if (!pass_end_abort) begin
                next.reply_pending[pass_end_core] = 1'b0;
                next.ack_pending[pass_end_core]   = 1'b1;
              end
            end
            if (tracker.home == HOME_DATA) begin
              next.home = HOME_DONE;
            end
          end
          PASS_REPLY: begin
            if (!pass_end_abort) begin
              next.reply_pending[pass_end_core] = 1'b0;
              next.ack_pending[pass_end_core]   = tracker.reply_kind != CORE_FILL_ERROR;
            end
          end
          default: begin
          end
        endcase
      end

      // A reader that merged as the request failed still gets its answer
      if (merge_valid && next.installed) begin
        next.reply_pending[merge_core] = 1'b1;
      end

      next.ack_pending = next.ack_pending & ~ack;

      if (complete) begin
        next.busy = 1'b0;
      end
    end
  end

  // Clock the entry only in cycles that change it
  assign write = rst || alloc_valid || merge_valid || home_sent || home_retry || home_grant ||
      home_data || home_fail || engine_sent || victim_sent || engine_done || victim_done ||
      pass_issue || pass_end || (|ack) || (tracker.home == HOME_BACKOFF) || snoop_lost ||
      complete || wb_grant;

  /* verilator lint_off PINCONNECTEMPTY */
  sp_idle_gate #(
      .IDLE_BITS(IDLE_COUNT_BITS)
  ) u_gate (
      .clk        (clk),
      .rst        (rst),
      .test_enable(test_enable),
      .active     (write),
      .idle_limit (cfg.entry_idle),
      .gate_enable(),
      .gated_clk  (entry_clk)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge entry_clk) begin
    if (rst) begin
      tracker <= '0;
    end else begin
      tracker <= next;
    end
  end

endmodule
